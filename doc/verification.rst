Verification
============

The block is verified at three levels with cocotb on the simulator. Common
blocks and units have self-checking testbenches of their own, and the two
tops are driven through their flat ports by one top-level testbench
(``dv/tb``). Expected values come from one transaction-level reference model,
``swrmodel`` in ``dv/model``, which was written from this specification
without reading the RTL. The model is bit-exact for the fixed-point
measurement chain (ingest, IFFT, CIR power, detector, refinement, arrival
time), for session sequencing and exchange records, and for the RTT and
burst arithmetic. Where the model and the design disagreed, the
specification decided which one was fixed. Every unit also carries
concurrent assertions in a bound checker (``rtl/checkers``), which are on in
every simulation, and a failed assertion fails the test. The RAM wrappers have
checkers of their own, bound to every instance. They check that an access has
a known enable and a known address below the depth, and that register-file
write data is known wherever its mask is set. One-port write data is not
checked, because a read-modify-write of a word that was never loaded carries
its unknown bits back legally. A register-file read of the word written in
the same cycle returns an unknown word from the macro models, so a unit that
used such a word would show unknown results.

Tests run on fixed seeds (``SEED``, default 1) and print their progress and
figures as they run. CI runs every check of this document in one schedule,
described under `Continuous integration`_.

Test suites
-----------

.. list-table::
   :header-rows: 1

   * - Suite
     - Tests
     - What it covers
   * - ``test-model``
     - 181
     - model self-tests, including the accuracy run of the model on the
       target channels, the formulas of the four integrity checks, and
       48,000 chains of noise alone at the reset detector registers
   * - ``common_fifo``, ``common_ram``, ``common_arith``
     - 7
     - FIFOs (the RAM-backed one in its buffered and held-head forms) under
       random rates and flushes, RAM wrappers at several macro
       shapes, the sequential divider and multiplier against Python
       integers
   * - ``timebase_unit``
     - 12
     - counter trims and loads across the 48-bit wrap, ToD and ToA joins in
       either order, frame-table reuse after 16 frames and after a tag wrap,
       parameter reads of live, TX and other-tag entries, answer
       backpressure, reset in mid-traffic, a timing event, CFO, result and
       ToD in one cycle followed by events at the least spacing, a TX event
       at every cycle of a result's arrival time, and a claim taken a cycle
       before, at and after the edge that writes the result's status, and
       with a drop mark, each answered exactly once with its slot, and CFO
       values at every cycle around an answer's fetch, with and without a
       parameter read that delays it, checked against the cycle of the load
   * - ``ingest_unit``
     - 10
     - line-rate chains bit-exact with the model, all eight zoom passes,
       interleaved tone maps of one size, every drop cause, each descriptor
       check failed alone and each of its limits admitted, backlog
       overflow, incomplete measurements by tag change and gap, reset,
       one-beat measurements with a new tag every cycle through the input
       delay, a TX event that moves a parameter read to step 1, and first
       beats in consecutive cycles whose second read misses both steps
   * - ``ifft_core``
     - 9
     - SQNR against NumPy at every size, bit-exact blocks with size changes
       and random stalls, impulses and tones, saturation and overflow,
       abort, reset
   * - ``cir_power``, ``fpdet_path``
     - 24
     - power, noise window edge cases, block and super-block maxima, peak
       ties, the IFFT stall with the crossing near and far from the peak,
       spikes at block and super-block edges with windows up to the CIR,
       single and two-path CIRs, wrapped first paths, saturated and
       overflowed chains, undetectable paths, chain combining, and the three
       integrity checks of the detector each alone, disabled, at their
       thresholds, with the pre-path span wrapping at 64 and 2048 points and
       as long as the CIR, and the guard case of the design review
   * - ``refine_unit``
     - 14
     - single paths at fractional delays, two close paths, wrapped paths,
       the fit tolerance check, no credible chain, abort and reset, an
       abort in the fit followed at once by a new measurement and
       measurements back to back with the fine-port accesses checked, the
       pulse window
   * - ``sched_unit``, ``sched_lite``
     - 29
     - bursts, spacing, retries, all sessions due in one tick, nine and
       sixteen initiator sessions started together, abort, delete and
       re-create while queued and in flight, the protocol model's
       counterexamples, backpressure, the first access after the sweep,
       follow-up turnarounds just under, at and over 2^32 ps, starts
       refused with 0, 33 and 63 exchanges, an abort or delete of the
       session whose entry waits at the head for result space (also with
       space returning in the cycles around the abort), records given back
       only as the matcher returns them with a burst's credits, and a reset
       while a request is offered
   * - ``matcher_unit``, ``matcher_lite``
     - 78
     - joins in either order, timestamp wrap, retries, timeouts, abort in
       flight, initiator bursts with late and missing reports, token classes
       across the wrap, random traffic with backpressure, reset, a re-send's
       claim behind a waiting cancel (the formal counterexample), a late
       answer after a cancel, answers in the cycle after their claims, a
       join answer that meets its slot's check clear, sixteen opens queued
       during the sweep, a retry open followed at once by its events, a
       slot stamped just before the longest tick's wrap, integrity causes in responder and initiator records, and averaging
       transfers ahead of their records with held, late and random RTT floor
       answers, and the unused records of bursts that end, fail or are
       aborted at each point
   * - ``rtt_unit``
     - 23
     - RTT bit-exact across the 48-bit wrap at both CFO signs, against true
       distance, bursts of 0 to 32 values at several trim fractions, eight
       bursts and a ninth refused, abort, backpressure, reset, a burst closed
       behind a last value that moves every entry with its slot claimed
       again at once, sixteen exchanges back to back
   * - ``host_full``, ``host_lite``
     - 40
     - registers and access types, coherent time read, windows, SLVERR
       cases, ring and FIFO delivery with backpressure, error and stray
       responses, full ring, interrupt coalescing, reset in mid-burst, the
       calibration and tone-map table cleared after a reset with every entry
       written, its read ports granted in priority order with the written
       words, a register access held off by the units, and the counter
       file: every unit counter at its fastest under back-to-back counter
       reads checked against the 48-cycle bound, a read in the sweep
       answering zero, an event in the first cycle after reset, reset in
       mid-count, the drop cause at the threshold and at the wrap, and the
       matcher's counters saturating
   * - ``top_full``, ``top_lite``
     - 87
     - end-to-end exchanges checked bit for bit against the model:
       registers, admission, responder and initiator exchanges, many
       sessions, undetectable paths, wrapped first paths (single and under
       a stronger echo, within 0.5 ns of the true delay), saturated
       estimates, timestamp wrap, missing acknowledgments, backpressure on
       every port, delete in flight, full ring, accuracy channels, reset in
       traffic and in the first cycle after reset. The edge cases below are
       also run through the tops.
   * - ``top_perf``
     - 4
     - AP-full latency and throughput at 160 MHz with four chains at 2048
       points, and the backlog high-water mark at line rate, once with the
       crossing 46 blocks after the search window's start and once with
       every chain in the geometry of the detector's longest hold, each
       combined first path and result checked against the model

The top-level edge cases each have a test of their own, in both suites
where the build has the feature. Records are checked against the model and
counted, so none may be lost or repeated, and every test ends with no
record reserved and the whole result space free again. The integrity
causes of every record are part of that comparison, and every test except
the ``integrity_`` ones fails if a record it reads carries a cause, because
no check may fire at the default thresholds on ordinary channels. The
testbench searches a window of N/2 samples at 64 points, because a window of
the whole CIR starts right after the peak and takes a trailing edge or a
later echo as the first path.

.. list-table::
   :header-rows: 1

   * - Tests
     - Builds
     - Stimulus and checks
   * - ``ring_slverr``, ``ring_decerr``
     - AP-full
     - One ring write answered SLVERR (or DECERR) while later bursts are in
       flight. ``RING_STATUS`` holds the error and the response, the
       ``RING_ERROR`` cause raises ``irq``, ``HOST_RING_ERR`` counts one,
       the space is zero, no burst starts after the error and
       ``RING_WR_INDEX`` stays at the failed slot. Clearing the error once
       the ring is idle restarts the writer at that slot.
   * - ``one_edge_reset``
     - both
     - ``rst_n`` is low from time zero through exactly one rising edge and
       is released at the next falling edge, with every bound checker on.
       A time-base load and a phase trim then step the epoch, and three
       responder exchanges of one session (a calibration read, an IFFT
       frame and a join each) are checked against the model. ``make
       test-powerup`` runs it from a random two-state start of the build,
       once per build and seed (``POWERUP_SEEDS``, 1 to 6), in CI. In the
       suites it runs from whatever state the test before it left.
   * - ``ring_stray``
     - AP-full
     - A write response with no burst in flight is counted in
       ``HOST_STRAY``, sets ``STRAY`` and changes nothing else.
   * - ``ring_stop``
     - AP-full
     - The enable is cleared with two bursts in flight. They complete, the
       ring then reports idle with ``RING_IDLE``, no burst starts while the
       enable is clear, and every record arrives after the restart.
   * - ``time_step``
     - both
     - A phase trim between our frame and its acknowledgment ends the
       exchange ``XST_TB_STEP``, and the next request carries no follow-up.
   * - ``exchange_timeout``
     - both
     - The response to an acknowledged frame never comes, so the exchange
       ends ``XST_TIMEOUT`` with only t1.
   * - ``abort_in_flight``
     - both
     - An abort with the frame in flight gives an ``XST_ABORTED`` record and
       an idle session of the next generation that a start alone runs
       again. A delete then frees it, and a start is refused.
   * - ``initiator_abort``
     - AP-full
     - An abort while a peer frame is measured ends the open exchange
       ``XST_ABORTED`` and the burst ``SST_ABORTED``, and the unused
       reservation is given back.
   * - ``initiator_invalid_summary``
     - AP-full
     - Half of the values trimmed from each end leaves fewer than two, so
       the summary is ``SST_INVALID``.
   * - ``unloaded_map_after_reset``
     - both
     - Every tone map is written valid, the block is reset, and maps 0 to 3
       are loaded again. A measurement naming map 5 is dropped with
       ``DROP_MAP``, and one naming map 3 completes.
   * - ``drop_no_event``, ``backlog_overflow``, ``size_beyond_build``
     - both, ``size_beyond_build`` AP-lite
     - Tones with no RX event, tones placed so that the backlog fills before
       the walk reaches them, and 2,048 points, three chains or 160 MHz in
       AP-lite. Each is dropped with its cause (from the model's admission
       rules) counted once, the ``DROP`` cause raises ``irq``, and the next
       measurement gives a result.
   * - ``map_checks``
     - both
     - Map 1's descriptor is written to fail one admission check at a time
       (not valid, ``log2n`` of 5 and of 12, no tones, 65 tones at 64
       points, ``2L`` one over ``T``, and a map that ends past the code
       space). In AP-lite a taper too long at 160 MHz fails the map and size
       checks together. Each measurement is dropped with ``DROP_MAP``
       counted once and no other counter stepped. Maps at each limit (64
       tones at 64 points, ``2L`` equal to ``T``, and a map that ends at
       code 8,192) are then admitted and give one result each.
   * - ``faded_direct_path``
     - AP-full
     - Four chains with the direct path 30 dB down on the strongest chain and
       clear on the weaker ones. The record must match the model, be valid
       and lie within 0.6 ns of the true direct path.
   * - ``undetectable_zero_fallback``, ``undetectable_zero_fit``,
       ``undetectable_quiet_fallback``, ``undetectable_quiet_fit``
     - both
     - Two responder exchanges whose responses carry all-zero tones, or
       tones of 16 LSB rms per component, on both chains at 64 points, so
       that every CIR power word is 0 (the model checks each channel).
       ``noise_k`` and ``min_snr`` are 0, so only the threshold's floor of 1
       keeps a word of 0 from crossing, and the refinement is off, or
       on with ``fit_tol`` 255. Every record must be ``XST_INVALID`` with
       ``toa_valid`` and t4 zero, as the model gives.
   * - ``noise_alone_20mhz``, ``noise_alone_80mhz``,
       ``noise_alone_160mhz``, ``noise_alone_1024``, ``noise_alone_2048``
     - ``_20mhz`` and ``_1024`` both, the others AP-full
     - Responder exchanges whose tones carry Gaussian noise of 45 LSB rms
       per component and no path, with the detector registers at reset but
       ``min_snr``, which is 27 (10 dB): 12 exchanges at 64 points for 20
       MHz (53 tones, a taper of 4 bins, two chains, refinement off), 80 MHz
       (54 tones, four chains) and 160 MHz (three chains), and 3 exchanges
       at 1024 and 2048 points (two chains). The refinement is on with
       ``fit_tol`` 255 except at 20 MHz. Each draw is kept only if a chain's
       tail floor lies under one power LSB and a crossing clears ``min_snr``
       over that floor as measured, the case that the detector's floor of
       one LSB rejects. The reset ``min_snr`` of 48 would reject such draws
       by itself. Every record must be ``XST_INVALID`` with ``toa_valid``
       and t4 zero.
   * - ``noise_floor_2048_20mhz``, ``noise_floor_2048_160mhz``,
       ``noise_floor_2048_fit``, ``noise_floor_1024_40mhz``,
       ``noise_floor_1024_80mhz``
     - ``_1024_*`` both, the others AP-full
     - Two responder exchanges each whose tones carry Gaussian noise and no
       path, at one level per exchange of 150 to 1,000 LSB rms per
       component, with every ``CIR_TAIL`` and ``DET_*`` register at reset
       (never written), ``REFINE_CTRL`` at reset but ``fit_tol`` 255 where
       the refinement is on, and calibrations drawn within ±1,000 ps. At
       2048 points the map takes tones 3 to 1000 on each side (taper 48,
       four chains): 20 MHz at 240 and 1,000 LSB rms and 160 MHz at 1,000
       and 300 with the refinement off, and 20 MHz at 1,000 and 190 with it
       on. At 1024 points the map takes tones 3 to 500 on each side and
       nulls the five DC tones (taper 32, four chains in AP-full, two in
       AP-lite): 40 MHz with the refinement off and 80 MHz with it on, at
       150 and 240 LSB rms. Each draw is kept only if a chain's floor is
       one power LSB or more and a sample crosses the noise threshold, so
       that only the SNR test can reject it. Every record must be
       ``XST_INVALID`` with ``toa_valid`` and t4 zero.
   * - ``calibration_offset_bw3``, ``calibration_offset_bw2``
     - ``_bw3`` AP-full, ``_bw2`` both
     - One path on two chains at 64 points. ``RX_CAL`` of chain 0 at the
       bandwidth is 20,000 ps (bandwidth 3) or 30,000 ps (bandwidth 2),
       chain 1's entry is its negative, and chain 1's path lies earlier by
       the difference and is three times stronger. The model must put the
       detector on chain 0 and the fit on chain 1, so the refinement's
       calibration difference is -40,000 or -60,000 ps, and every record
       must match the model.
   * - ``scan_tie``
     - both
     - One path on one chain at 64 points with real tones, placed 1/8
       sample before sample 0 by a timing offset of 128, so the fine
       response is real and peaks at fine point 63. The window is 5
       samples, both threshold factors and the minimum SNR are 0, and
       ``fit_tol`` is 255. The pulse table is solved from the model's fine
       response so that the first path cancels the residual at every scan
       point and at point 1, and leaves a large residual at point 3, which
       the model checks. The second scan then ties at zero, and its local
       fit from point 2 climbs to a second, earlier path. The records must
       match the model.
   * - ``unloaded_map``
     - both
     - All eight tone maps are loaded and map 5 measured, then the block is
       reset and maps 0 to 3 alone are loaded. ``MAP_CTRL`` of maps 4 to 7
       reads zero, and a measurement naming map 5 is dropped
       ``MEAS_DROP_MAP`` with ``DROP_MAP`` counted once and no result. A
       responder exchange whose response names map 5 then ends
       ``XST_INVALID`` with no ToA, and the next exchange, on map 0, is
       complete and its request carries no follow-up.
   * - ``claim_result_sweep``
     - both
     - One responder session of 36 exchanges on one channel, with TX-done
       ahead of each response. The first exchange finds the cycle at which
       ``MEAS_DONE`` steps, counted from the first tone beat, by reading it
       back to back. Each later exchange places the MAC's RX event one cycle
       further across a window from 24 cycles before that step to 8 after
       it, so a claim lands in the cycle of the result write at one of them.
       Every offset must be reached, the step must stay where the first
       exchange found it, and every exchange must end once, complete, with
       t1 and t4 equal to the model's, no timeout (``XCHG_TIMEOUT`` of
       100,000 cycles) and no lost claim. ``irq`` rises on every delivered
       record (``COAL_COUNT`` of 1), and the delivery cycle must stay level
       while the claim waits for the result and then rise with the offset,
       which shows that the window spans the cycle in which the two meet.
       On the current RTL the record time is level up to 10 cycles
       (AP-lite) or 12 cycles (AP-full) before the step and then rises by
       one cycle per cycle of offset.
   * - ``integrity_lead``, ``integrity_spread``, ``integrity_prepath``
     - both
     - Each check on a channel made for it, two exchanges at the default
       thresholds: a copy of the frame 32 samples ahead of the direct path
       on every chain (80 MHz, 1,024 points), an early path 16 samples ahead
       on chain 0 alone (40 MHz, 512 points, a spread of about 400,000 ps
       with a lead of 17), and energy 22 dB under the direct path, 20
       samples ahead in the middle of a block the check reads (80 MHz,
       1,024 points). The model must give a valid result with exactly that
       cause, the records must match it, counters 32 to 35 must count the
       records and ``INTEGRITY`` must be set. The same channels with only
       that check's enable clear give records with no cause.
   * - ``integrity_prepath_wrap``
     - both, 2,048 points AP-full
     - Pre-path energy wrapped to the end of the CIR: at 64 points with a
       span of 16 and a guard of 8, and at 2,048 points with the defaults,
       where the check reads blocks 63 and 62.
   * - ``integrity_interrupt``
     - both
     - With coalescing off, one flagged record sets ``INTEGRITY`` alone.
       ``irq`` stays low while it is masked, rises when bit 6 of
       ``IRQ_ENABLE`` is set, and falls when the cause is cleared. A record
       with no cause leaves it clear.
   * - ``integrity_rtt_floor``
     - AP-full
     - An initiator burst whose true RTTs are 150,000, 12,000, -400, 90,000
       and 300,000 ps against a floor of 20,000 ps. The two low ones are
       flagged in their records and left out of the summary, which gives
       ``n_flagged`` of 2 and cause 4, and ``INTEG_RTT_FLOOR`` counts 2.
       With the floor's enable clear the same burst stores all five.
   * - ``integrity_registers``
     - both
     - Reset values, field widths and the AP-lite zeros of the six
       integrity registers, and counters 32 to 35 zero after reset.
   * - ``follow_up_limit``
     - both
     - The time base runs at 65,535 ps a cycle, and the response of each
       exchange is placed by its cycle, coarse index and phase so that
       t4 - t1 modulo 2^48 is 2^32 - 1, 2^32, 2^32 + 2^20, 2^32 - 2^20 and
       2^48 - 1 ps (t4 a picosecond before t1). The records must show
       those turnarounds, and the next request must carry t1 and t4 below
       2^32 ps and ``fu_valid``, ``fu_token``, ``fu_t1`` and ``fu_t4`` all
       zero at or above it.
   * - ``counter_events``
     - both
     - Each counter is stepped at the ports by its own event: every drop
       cause (``DROP_SIZE`` in AP-lite only, because AP-full takes every
       size the fields can name), a valid and an invalid result, an orphan
       CFO value, a TX event on a live entry, a result whose entry a newer
       frame took, a claimed entry reallocated before its tones, late,
       stale and early MAC events, a peer frame with no burst, a TX-done
       that the matcher must refuse, and sixteen one-beat measurements with
       a new tag every cycle. After each step all 36 indices must read what
       the step's own stimulus gives, 64 cycles after its last event. The
       split of the one-beat run into ``DROP_INCMP`` and ``DROP_BUSY`` and
       the lost marks are not fixed by the specification, so the drops must
       add up to one per measurement and at least one mark must be lost.
   * - ``counter_results``
     - both
     - Responder exchanges (with one ring write answered SLVERR and a stray
       response in AP-full) and an initiator burst. Every index must match
       the records delivered, the measurements behind them and the two ring
       events.
   * - ``integrity_counters``
     - both
     - One flagged record of each detector check and, in AP-full, the RTT
       floor burst of ``integrity_rtt_floor``. Every index must match the
       records.
   * - ``counter_back_to_back``
     - both
     - An orphan CFO value in each of 400 cycles while counter reads run
       back to back. Every read must lie between the events at least 48
       cycles older and those before it, and a read placed exactly 48
       cycles after the last one must give 400.
   * - ``matcher_saturation``
     - both
     - Stale TX-done events as fast as the matcher takes them: exact 48
       cycles after the first 1,000, then 65,535 after 65,540 and three
       more.
   * - ``counters_across_reset``
     - both
     - Reset while orphan CFO values arrive every cycle, with the values
       going on into the first cycle after reset and, in AP-full, a stray
       write response in that cycle. Reads in the counter sweep, and every
       read but that of ``HOST_STRAY``, must answer zero, and
       ``HOST_STRAY`` must read 1 in cycle 78. New events are then counted
       from zero.
   * - ``counter_read_timing``
     - both
     - RVALID two cycles after a counter read executes and one cycle after
       any other register read.
   * - ``initiator_abort_two_open``
     - AP-full
     - An abort while the second exchange of a burst awaits its report and
       the third is measured, so two slots of one burst retire back to back.
       Both records are ``XST_ABORTED`` as the model gives them, the burst
       ends ``SST_ABORTED`` and its credits and reservations come back. A
       new burst then gives a summary equal to the model's.
   * - ``initiator_late_report``
     - AP-full
     - Six exchanges whose reports come one exchange late, with the fourth
       report missing, so the reports of the fifth and sixth exchanges each
       find two exchanges awaiting a report. Every record matches the model,
       the fourth ends ``XST_NO_REPORT`` at the report timeout and the
       summary stores five values.
   * - ``timeout_ring_held``
     - AP-full
     - The ring's write address channel is held and the host interface is
       filled with failed exchanges, so no record can be delivered. The
       first two exchanges of an initiator burst complete and wait for
       delivery in both lanes, so the third peer frame must wait. With
       ``XCHG_TIMEOUT`` at 0, its least value, a responder session of three
       exchanges is never answered. Its first two exchanges must each end
       within 352 cycles of their stamps. The end is seen as the session's next
       request, which may add 164 cycles (the open's issue, one tick of 100
       cycles and the dispatch). The ring is held for at least 6,000 cycles,
       and then every record and the summary must match the model.
   * - ``timeout_ring_held_responder``
     - AP-full
     - The same held ring and least timeout with no initiator burst.
   * - ``followed_exchange_not_dropped``
     - AP-full
     - The TX-done of our acknowledgment of the first frame is held back,
       so the second frame brings the first exchange's follow-up while it
       waits for t3, and the third frame, with no report, finds two
       exchanges open. The first must not end ``XST_NO_REPORT``. Once its
       TX-done comes it ends ``XST_COMPLETE`` with the model's four stamps,
       and the third frame takes its lane. The later reports come in
       report-only events, and every record and the summary match the
       model.
   * - ``followed_exchange_timeout``
     - AP-full
     - As ``followed_exchange_not_dropped``, but the TX-done of the first
       acknowledgment never comes, with ``XCHG_TIMEOUT`` at 20,000 cycles.
       The first exchange must end ``XST_TIMEOUT`` with t1 and t4 from its
       follow-up, t2 from its RX answer and t3 at 0, and the summary counts
       it dropped, as the model gives them. ``mac_rx_ready`` stays low while
       the third frame waits, and must rise more than 20,000 and at most
       21,428 cycles after the first frame was taken (the bound of 21,108
       at G = 8, 20 cycles for the open and 300 for the delivery that frees
       the lane).
   * - ``frame_takes_free_lane``
     - AP-full
     - With the ring held and the host interface full, the first exchange
       of a burst of two completes and cannot be delivered. The second
       frame, the TX-done of our acknowledgment and the report that
       completes the second exchange must each be taken within 2,000
       cycles while the ring is still held. After the release both lanes
       retire and the burst ends, every record and the summary match the
       model, and every credit and reservation comes back.
   * - ``frame_takes_delivered_lane``
     - AP-full
     - The host interface is filled until it has no room and no record
       waits. Two frames of a burst of three open both lanes with no
       follow-ups, the ring is opened for exactly one write, and a report
       completes the second exchange, whose record takes that room. A
       report then completes the first exchange, whose record cannot be
       delivered. The third frame, the TX-done of our acknowledgment and
       its report must each be taken within 2,000 cycles while the ring is
       still held, because the secondary lane is free. Every record and the
       summary match the model, and every credit and reservation comes
       back.
   * - ``abort_at_queue_head``
     - both
     - A filler session of failed exchanges fills the ring of four slots
       (AP-full, never read) or the 32-record FIFO (AP-lite), so ``SPACE``
       reads 0. Two responder sessions are queued, the first at the head,
       and ``mac_req_valid`` stays low. The abort of each must be answered
       within 20,000 cycles and the access after it must execute. Neither
       session ever makes a request, and every filler record matches the
       model.
   * - ``abort_behind_frame_enable``, ``abort_behind_frame_slverr``
     - AP-full
     - An initiator burst of 24 exchanges with refinement off, the peer
       sending each frame 10 cycles after the local outcome of the one
       before. Once the burst is live the ring is stopped, by clearing the
       enable or by a SLVERR on its first write, until a peer frame has
       waited 1,000 cycles at the RX port. 3,000 cycles later the abort of
       a configured idle session and then the write that lets the ring go
       on (the enable, or one to the error bit) must each be answered
       within 20,000 cycles. The burst then completes, and every record and
       the summary match the model.
   * - ``abort_gives_back_space``
     - AP-full
     - Initiator bursts in a ring of 16 slots aborted at each point: three
       in a row with the first exchange delivered and the second past its
       local outcome, then before the burst is live, live with no exchange,
       one exchange before and one after its local outcome, and two
       exchanges past their local outcome (three exchanges a burst). Once
       every record is accepted and confirmed, ``RESERVED`` must read 0 and
       ``SPACE`` 15 after each burst. The records match the model
       (``XST_ABORTED`` for the exchanges cut short) and the summary is
       ``SST_ABORTED``.
   * - ``outputs_low_in_reset``
     - both
     - A write and a read wait with BREADY and RREADY low, a send request
       with ``mac_req_ready`` low, and in AP-full a ring write with AWREADY
       low and, in a second round, with WREADY low. ``rst_n`` falls 1 ns
       into a cycle. Every valid and ready output must be low 0.2 ns later,
       before the next edge, and at every edge of the reset. A write and a
       read made from the first cycle after reset must be answered
       correctly.
   * - ``ring_error_stops_writer``
     - AP-full
     - Write responses are held while a filler session puts four writes in
       flight with more records waiting. They are then released with 0 to 3
       OKAY responses before a SLVERR and a gap of 0 to 10 cycles ahead of
       the SLVERR, 32 trials in all. ``m_axi_awvalid`` must stay low from
       the cycle after the error response until the error bit is cleared,
       ``RING_WR_INDEX`` must stay at the failed slot, and the writer must
       start again from it. A write whose AWVALID rose in the cycle of the
       error response was started before the error and is allowed. Every
       record matches the model.
   * - ``calibration_read_then_write``
     - both
     - Runs of 12 TX events two cycles apart on one frame-table entry,
       with gaps of 10 cycles. ``TX_CAL``, ``RX_CAL``, a tone-map word and
       a session word are each read and written 1 to 4 cycles later. The
       read must return the value before the write, and the write must take
       effect. A monitor on the time base's calibration port checks that
       the request holds until ``ack``. A write waits while a run of events
       at the least spacing lasts, because the PHY's words take the write
       port in every cycle, so the runs are kept short.

Each AP-lite suite (``host_lite``, ``sched_lite``, ``matcher_lite`` and
``top_lite``) reuses the testbench wrapper of its AP-full suite
(``host_full``, ``sched_unit``, ``matcher_unit`` and ``top_full``). Its file
list puts ``lite_build.sv`` ahead of the wrapper, which defines
``SWR_TB_LITE`` and so selects the AP-lite module name, parameters and ports.
``top_perf`` does the same with ``perf_build.sv``, which defines
``SWR_TB_PERF`` and adds the cycle-count probes to the AP-full wrapper. The
tests of ``top_full`` and ``top_lite`` are defined once in
``dv/tb/topsuite.py``, each with the builds it runs on, and keep their
``top_full_`` and ``top_lite_`` names.

The specification does not bound how long a peer frame waits at the RX port.
The MAC ports are not ordered against the host's close, and a frame that needs
a lane waits in the pipeline until the lane's record and averaging transfer
are delivered, so a frame still waiting when the close is taken is counted as
``no_burst``. ``test_random_initiator`` therefore gives the close only after
the matcher has taken the burst's last peer frame, and all its checks stay.
Run alone, it passes for seeds 1 to 20.

``make accuracy`` runs the 60 target channels through both tops and compares
every record with the model. It takes about 14 minutes for AP-full and 11
for AP-lite on a machine shared with other jobs, so CI does not run it.
Channel n of the target set (n from 0 to 59) is drawn from seed 1000 + n
alone, and the session's n-th exchange carries it (the development set uses
seeds 0 to 199 the same way).

The set spans the channel class of the accuracy target. Every channel is an
80 MHz frame at 1024 points with tones 3 to 500 on each side of DC, a
direct path and one to five echoes. Every chain has the same path delays and
powers, and each chain has its own path phases. NumPy's default generator,
seeded with the channel's seed, draws in this order, each value uniform over
its range:

#. the direct-path delay, 16 to 32 samples
#. the echo count, 1 to 5
#. the delay of each echo after the direct path, 10 to 200 ns
#. the amplitude of each echo, 0.2 to 1, and then which echo is set to 1,
   the strongest
#. the direct path's power below the strongest echo, 0 to 6 dB
#. the phase of every path on every chain
#. the CFO, -20 to 20 ppm
#. the noise of every chain, 25 dB below the chain's mean tone power
#. the RX event's coarse index (-40 to 39 samples), PHY timing offset (-300
   to 299 in 1/1024 sample) and sub-cycle phase (0 to 2351 ps).

The tones are scaled to -6 dBFS and rounded, so no estimate saturates. The
run programs the taper of 160 bins, the pulse table of that map, zero
calibration, the detector's factors and window at their register defaults
with a minimum SNR of 40 (15 dB), and the refinement at its register
defaults.

The whole set is built before the first exchange, so it is the same on
every run and every RTL, whatever the exchange timing. The run logs a
SHA-256 fingerprint of the set. The model self-test
``test_target_set_is_the_recorded_one`` compares it, for four and two
chains, with the fingerprint recorded in the test, and
``test_accuracy_set_ignores_draw_order`` builds the set a second time,
backwards and with unrelated draws between the channels, and
checks that every channel is equal. The run also reports the flagged
results per cause, from the model and from counters 32 to 35, and fails on
any.

``python3 -m swrmodel.accuracy`` (in ``dv/model``) measures the same
channels with the model, each with its own timing offset and the settings
above, and gives the figures of ``make accuracy`` wherever the RTL equals
the model. ``--chains`` sets the chain count, and ``--first-seed S`` draws
the 60 channels from seeds S to S + 59 instead of the target set. The
self-test ``test_target_seeds_meet_the_accuracy_target`` runs the target
set for four and two chains. The figures below come from the model on
commit b56fff3, and the model of commit d80144e, with the detector's floor
of one LSB, gives the same. The target set and four further draws of 60
channels are given, because one draw of 60 says little about the class.

.. list-table:: Accuracy of the model on the channel class (``python3 -m swrmodel.accuracy``)
   :header-rows: 1

   * - Channels
     - Chains
     - RMS error
     - 95th percentile
     - Invalid
     - Flagged
   * - target (seeds 1000 to 1059)
     - 4
     - 13.035 ns
     - 0.363 ns
     - none
     - 1 (pre-path, seed 1058)
   * - seeds 2000 to 2059
     - 4
     - 0.401 ns
     - 0.438 ns
     - none
     - none
   * - seeds 3000 to 3059
     - 4
     - 0.332 ns
     - 0.563 ns
     - none
     - none
   * - seeds 4000 to 4059
     - 4
     - 0.441 ns
     - 0.856 ns
     - none
     - none
   * - seeds 5000 to 5059
     - 4
     - 0.382 ns
     - 0.523 ns
     - none
     - none
   * - target (seeds 1000 to 1059)
     - 2
     - 13.029 ns
     - 0.251 ns
     - none
     - 1 (pre-path, seed 1058)
   * - seeds 2000 to 2059
     - 2
     - 0.188 ns
     - 0.331 ns
     - none
     - none
   * - seeds 3000 to 3059
     - 2
     - 0.162 ns
     - 0.296 ns
     - none
     - none
   * - seeds 4000 to 4059
     - 2
     - 0.980 ns
     - 0.961 ns
     - none
     - none
   * - seeds 5000 to 5059
     - 2
     - 0.396 ns
     - 1.043 ns
     - 1 (seed 5002)
     - none

The target is missed (see Known issues). ``make accuracy`` on commit 7fd9ea3
gives the model's figures on both tops, with every record equal to the
model. It fails on the target, as the model does.

.. list-table:: ``make accuracy`` on the target set
   :header-rows: 1

   * - Build
     - RMS error
     - 95th percentile
     - Invalid results
     - Flagged results
   * - AP-full, 4 chains
     - 13.035 ns
     - 0.363 ns
     - none
     - 1 (pre-path, seed 1058)
   * - AP-lite, 2 chains
     - 13.029 ns
     - 0.251 ns
     - none
     - 1 (pre-path, seed 1058)

``python3 -m swrmodel.accuracy --integrity --min-snr 40`` (in ``dv/model``)
gives the model's figures at the integrity defaults for each channel at
timing offsets of -300, 0 and 300/1024 sample. The figures below were
taken on commit b56fff3, and commit d80144e gives the same.

.. list-table:: Integrity figures of the model, largest over the channels
   :header-rows: 1

   * - Channels
     - Lead
     - Chain spread
     - Pre-path energy over the floor
     - Flagged (channel and offset)
   * - development, 4 chains
     - 17 samples
     - 12,500 ps
     - 15.6 dB
     - none
   * - development, 2 chains
     - 17 samples
     - 137,500 ps
     - 15.4 dB
     - none
   * - target, 4 chains
     - 17 samples
     - 100,000 ps
     - 29.4 dB
     - 1 pre-path (seed 1058)
   * - target, 2 chains
     - 17 samples
     - 25,000 ps
     - 29.8 dB
     - 2 pre-path (seed 1058)
   * - default threshold
     - 24 samples
     - 250,000 ps
     - 21.1 dB (128)
     -

The chain spread reaches 137,500 ps on a development channel where one chain
sees the direct path and the other loses it under stronger echoes, so the
spread default sits above the set's 200 ns echo span. The pre-path energy
is mostly the far sidelobes of the strongest paths. On seed 1058 it is the
direct path itself, which the detector misses (see Known issues).
``make model`` runs the Murphi protocol models (``model/murphi``),
also outside CI.

Coverage
--------

``make coverage`` runs every cocotb testbench in ``dv/tests`` on Verilator
with line, branch and user cover counters, merges the counters with
``verilator_coverage`` and reports the figures of the RTL. The testbenches
are the ones that ``make test`` runs on the simulator, unchanged. Each
testbench is built once by ``scripts/coverage_test.sh`` in
``build/coverage/<test>`` and run there, or in the same shards as on the
simulator, from a random initial state of every register and memory, seeded
by ``SEED``. The figures count every file under ``rtl/`` except the exclusions
in ``dv/coverage_waivers.txt``, each with its reason: the memory macro
models in ``rtl/ram``, the bound checkers in ``rtl/checkers`` and the time
base's carry-select adder, whose continuous assignments carry no counters.

The target is 90% of lines and 90% of branches over the whole RTL. A line
is hit when a test executes its block or arm, and a branch when a test takes
that arm of an ``if``, ``case`` or conditional operator. The target also
fails on a missing tool, a test that leaves no counters, an RTL file with
logic that no test elaborates, counter data that cannot be parsed, and a
test that fails on Verilator without a line in ``dv/known_failures.txt``.
Code inside a generate branch that no test elaborates has no counters. The
last full run (``make coverage`` in ``.ci/run``, seed 1, on commit 3c9c567)
gave 96.0% of lines and 96.4% of branches, with all 41 functional cover
points hit.

The functional cover points of the top are ``cover property`` statements in
``rtl/checkers/swr_core_cov.sv``, bound to ``swr_core`` in the coverage
build. Each drop cause, the measurement abort, a saturated tone, a wrapped
credible first path, a result with no credible chain, valid, invalid and
rejected results, requests of each role and with follow-up stamps, re-sends,
host aborts, each matcher discard class, each exchange record status, a
complete exchange whose local stamps straddle the 48-bit wrap in each role,
valid and invalid burst summaries, result space running out, a ring error
response, the interrupt, each ranging-integrity cause in an exchange record
and a summary that left an exchange out by the RTT floor each have a point. A point that no test hits
fails the target unless ``dv/known_failures.txt`` lists it.

Formal proofs
-------------

``make formal`` runs the default tasks of every SymbiYosys job under
``formal/``. The scheduler's job (``formal/sched``) proves that no session
is issued twice, that a re-send goes only to a session in flight, and that
each due session is dispatched within a stated bound. Each rule is a
one-expression assertion in the proof harness and also concurrent SVA in the
bound checker that every simulation runs. The harness builds the scheduler
with the initiator role and lets every session be configured in either role,
so initiator bursts are in the proofs: the averaging-slot claim, a refused
claim that puts the session back on the wheel, the burst request and its
re-send, the local outcomes, the close by exchange count or by burst
duration, and ``OUT_BURST_END``. The rules are proved unbounded by
k-induction of depth 14 with bitwuzla at 4 sessions and 8 wheel slots and at
2 sessions and 2 wheel slots, for any tick length, configuration (with at
most 32 exchanges per burst, the specified range), credits returned, claim
answers and result space, with lemmas on the session states, the wheel lists
and the walk written as assertions in the harness. Two more proof tasks
build the scheduler without the initiator role, as AP-lite does, at the same
two sizes. Three cover tasks show in a narrower setting that the proofs'
assumptions leave in a responder's request, re-send and second request, and
an initiator's refused claim, burst request, second exchange, close and
burst end. A task outside CI also reaches the close of a burst by its
duration. The lemmas, sizes and engines are given with the scheduler's
specification.

Each task runs as a SymbiYosys process of its own, in
``build/formal/<job>/<job>_<task>``, and takes one job slot, so the base case
and the induction of a proof run one after the other. Under ``make -jN`` the
target takes its slots from make, so it never runs more than N tasks and
shares the machine with the other jobs of the CI schedule. Without ``-j`` it
runs as many tasks at once as there are cores, or ``FORMAL_JOBS`` if that is
set. The tasks start in the order of their jobs' task lists, taking one job
after the other in turn, so each job lists its longest tasks first. The
target prints each task's result, depth, wall time and processor time as the
task ends, and then the totals. A task fails the target if it fails, ends in
an error or an unknown result, or is still running after ``FORMAL_TIMEOUT``
seconds (1,200 by default, 3,000 in CI), so an undecided proof never passes.

The matcher's job (``formal/matcher``) checks that every responder exchange
ends with exactly one record, and that the record names the exchange's own
session. The harness drives the matcher through its ports only and counts
at the ports, so it does not depend on the slot logic inside. For each
session it counts the exchanges opened (an open without ``open_retry``) and
the records sent, and it counts the records whose slot has not yet come
back as a credit. Four obligations are checked.

* A record names a session that still owes one.
* A credit comes back only after a record, so no slot is freed by an
  exchange without its record.
* With every credit back, no session owes a record, and no record is
  waiting for its credit.
* Join requests name only the slots in use.

The ``claims2`` task adds two checks of the join port. A slot has at most
one claim out with the frame table in each direction, so a waiting cancel
leaves before the slot's next claim. A late answer, which the frame table
sends for a claim after taking its cancel, joins nothing and is counted in
``join_unmatched`` (unless the slot's other direction has a claim out with
the same tag, because an answer does not name its direction).

The matcher is built with 2 sessions and with ``SLOTS = 2``, which lets
opens take only the two lowest slots and holds the others cleared. The
tasks whose names begin with ``full`` build it with the initiator role (as
in AP-full) and still open responder exchanges only, so the responder path
of AP-full's matcher is checked too. The other tasks build it without the
initiator role (as in AP-lite). The matcher's data register file is replaced
by a stand-in with free read data, because no obligation reads a stamp. The
open queue keeps the 32x46 register file's own model, because the opens it
holds drive every obligation. The harness follows the specification of the
matcher's neighbours, and each rule carries its reason in the harness.

* The scheduler opens only with a free credit, never a session already in
  flight, and never a session whose abort it is holding. A re-send follows
  the session's ``OUT_RETRY``. Every send takes the session's next token
  (tokens skip 0), and opens carry the session's generation, which each
  abort advances.
* The MAC names configured sessions and reports only frames that were sent,
  so a TX-done or response of our own frame never names a token newer than
  the session's last send. Other fields, event kinds and statuses are free.
* The frame table answers each outstanding claim once, in any order and
  after any delay, with any status and epoch. After taking a cancel it can
  still answer that claim once, ahead of the answers of the claims taken
  after the cancel, and it takes a claim of the same slot, direction and tag
  only after that late answer has been presented. The harness keeps one late
  answer at a time, and a cancel whose tag the slot's last claims of both
  directions carry leaves none, because a cancel does not name its
  direction.
* The host accepts only records it has received. Every valid and its
  payload hold until ready.
* Both timeouts lie between 0 and 15 cycles and may change in any cycle.
  Reset is asserted in the first cycle only.

The default tasks are listed below. The bounded checks use ABC ``bmc3``,
and the two checks of depth 32 run it with CaDiCaL as its SAT solver
(``bmc3 -c``). The cover tasks use yices through smtbmc. They hold every
ready high and send no responses, to shorten their search, and each of their
traces is also a trace of the full setting.

.. list-table:: Default tasks of the matcher's job
   :header-rows: 1

   * - Task
     - Build and checks
     - Depth
   * - ``fullbmc2``
     - with the initiator role and responder opens, the four obligations
     - 32
   * - ``deepbmc2``
     - without the initiator role, the four obligations
     - 32
   * - ``deepcover2``
     - as ``deepbmc2``, the second record of each session
       (``c_second_each``), searched from step 28 on
     - 32
   * - ``claims2``
     - as ``deepbmc2``, with the two checks of the join port
     - 20
   * - ``cover2``
     - as ``deepbmc2``, a re-send, a first record, an aborted record and a
       record of each session
     - 20
   * - ``bmc2``
     - as ``deepbmc2``
     - 20

``c_second_each`` is reached once each session has sent its second record.
``deepcover2`` reaches it at step 31, and a depth of 32 checks steps 0 to
31, so the two checks of depth 32 hold the shortest trace in which each
session opens and ends a second exchange. A bounded check of the full
setting to depth 31, with ``c_second_each`` written as an assertion, passed,
so no shorter trace exists. It was run with the target's script outside the
job on commit 579fb07 (281 s, 260 s of processor time). In the build with
the initiator role, ``fullcover2`` reaches the same point at step 31. Note
that a bounded check holds only the traces that fit its depth, so an
exchange delayed by longer timeouts or later answers ends beyond it.

These depths were found on the matcher before its slot store held the slot
words. On the pass pipeline (commit d6e61ff), records, outcomes and
retirements are passes of their own and a sweep check takes every second
issue while a slot is busy, and the tick of a timeout is at least four
cycles, so every record comes later. ``cover2`` reaches ``c_resend`` at
step 13, ``c_record_first`` at step 16 and ``c_aborted`` at step 28, and
``c_both_sessions`` is not reached by step 29. ``deepcover2`` does not reach
``c_second_each`` by step 40. Both tasks still run in CI and fail, and
``formal/known_failures.txt`` lists them, so the formal target reports them
as known and does not fail. A task listed there counts as known only when it
ends with a failed verdict, never on an error or a time-out. The two checks
of depth 32 therefore hold the first exchange of a session and an abort,
but not an exchange of each session or a second exchange of either
(listed in the known issues).

Four further tasks run with ``FORMAL_ALL=1`` only. ``fullcover2`` is
``deepcover2`` in the build with the initiator role. ``bmc4`` and
``deepbmc4`` are ``bmc2`` and ``deepbmc2`` at 4 slots. ``prove2`` is the
unbounded proof (ABC ``pdr`` after ``scorr`` and ``dc2``), which fails while
it gives no verdict.

The same rules run as concurrent assertions in ``swr_matcher_chk``, in
their own section, so every simulation checks them at full size. There the
counts cover both roles: a responder record must be owed by its session, an
initiator record must name a session that has opened a burst, a credit of
one slot needs a responder record before it, and with no slot out (bursts
count two) no record is owed.

Results
^^^^^^^

The table gives one run of ``make -j3 BUILD=build_formal FORMAL_TIMEOUT=3000
formal`` on commit 10f3a68, which ran at most 3 tasks at once on a machine
that other jobs loaded to an average of about 7 on 8 cores. The target
passed in 764 s with 1,809 s of processor time. Each task's wall time
includes any wait for a core. ``fullbmc2`` started first and ended last, so
it sets the target's wall time.

.. list-table:: Default tasks, ``make formal`` on commit 10f3a68
   :header-rows: 1

   * - Task
     - Result
     - Engine
     - Wall time
     - Processor time
   * - ``sched:prove``
     - proved, unbounded
     - k-induction of depth 14, bitwuzla
     - 118 s
     - 102 s
   * - ``sched:provelite``
     - proved, unbounded
     - as ``prove``
     - 110 s
     - 98 s
   * - ``sched:prove2``
     - proved, unbounded
     - as ``prove``
     - 26 s
     - 26 s
   * - ``sched:prove2lite``
     - proved, unbounded
     - as ``prove``
     - 23 s
     - 24 s
   * - ``sched:cover``
     - ``c_issue``, ``c_resend`` and ``c_second_issue`` at step 45
     - yices
     - 66 s
     - 64 s
   * - ``sched:cover4``
     - ``c_issue``, ``c_resend`` and ``c_second_issue`` at step 49
     - yices
     - 61 s
     - 54 s
   * - ``sched:coverinit``
     - ``c_claim_refused`` and ``c_burst_request`` at step 28,
       ``c_close`` at step 29, ``c_second_exchange`` and ``c_burst_end``
       at step 30
     - yices
     - 31 s
     - 32 s
   * - ``matcher:fullbmc2``
     - no failure to depth 32
     - ABC ``bmc3 -c``
     - 763 s
     - 711 s
   * - ``matcher:deepbmc2``
     - no failure to depth 32
     - ABC ``bmc3 -c``
     - 370 s
     - 325 s
   * - ``matcher:deepcover2``
     - ``c_second_each`` at step 31 (on the pass pipeline not reached by
       step 32, a listed failure)
     - yices
     - 197 s
     - 175 s
   * - ``matcher:claims2``
     - no failure to depth 20
     - ABC ``bmc3``
     - 73 s
     - 71 s
   * - ``matcher:cover2``
     - ``c_resend`` at step 10, ``c_record_first`` and ``c_aborted`` at
       step 12, ``c_both_sessions`` at step 19 (on the pass pipeline
       ``c_resend`` at 13 and ``c_record_first`` at 16, the others not by
       step 20, a listed failure)
     - yices
     - 79 s
     - 81 s
   * - ``matcher:bmc2``
     - no failure to depth 20
     - ABC ``bmc3``
     - 40 s
     - 42 s

The tasks outside CI ran in one run of ``make -j3 BUILD=build_formal/all
FORMAL_ALL=1 FORMAL_TIMEOUT=1500 formal`` on commit 10f3a68, beside the
default tasks, which passed again. ``deepbmc4`` was added after that run.

* ``fullcover2`` reached ``c_second_each`` at step 31 (720 s, 649 s of
  processor time).
* ``bmc4`` found no failure to depth 20 (44 s, 39 s of processor time).
* ``coverdur`` reached ``c_duration_close`` at step 38 and its other points
  at step 36 (89 s, 79 s of processor time).
* ``prove2`` proved at once that join requests name only the slots in use
  (``p_claim_slot``), but it gave no verdict on the three record obligations
  before its limit of 1,500 s stopped it. It failed, and the target failed
  with it (exit status 2).
* ``deepbmc4`` found no failure to depth 32 (1,144 s, 1,105 s of processor
  time). It was run with the target's script from a copy of its settings
  on commit 44535e5, and no cover of the second records was run at 4
  slots.

A second run, ``make -j3 BUILD=build_formal/head FORMAL_TIMEOUT=3000
formal`` on commit dc3d4a5, whose default tasks are the same, passed in
935 s with 2,345 s of processor time, at a similar load.
There ``fullbmc2`` took 934 s and 926 s of processor time, and ``deepbmc2``
457 s and 448 s.

In CI the formal target is one job of the make schedule, and its wall time
is at least that of ``fullbmc2``. In the run of ``.ci/run`` on commit
6fa99bf (see `Continuous integration`_) it passed all 13 tasks in 1,553 s
with 2,126 s of processor time, and was the longest job. ``fullbmc2`` took
837 s there, and the other tasks waited for job slots while the top-level
suites ran.

Synthesis and layout
--------------------

``make synth`` synthesizes AP-full and AP-lite for ASAP7 at the slow corner
(SS libraries, RVT cells) against the 425 MHz clock in
``syn/constraints.sdc``. The RAM macros that the wrappers instantiate are
read as library cells. Each unit is kept as one level of hierarchy, so cells
and failing endpoints are counted per unit. The figures are written to
``build/synth/<top>/summary.txt``. The target fails on a synthesis error, on
a constraint that was not applied, and on a report that is missing or cannot
be read. Slack is timed with an ideal clock and wires estimated from fan-out,
before any repair, so it is pessimistic compared with a layout. Synthesis
aims at 94% of the period. It otherwise trades all spare time for area
against its own estimate of the layout, which left this reported slack up to
200 ps short while the layout met timing. On the area rework (commit
068175d) both builds met the clock with no failing endpoint (AP-full
+10.0 ps, AP-lite +52.3 ps). Slack still moves by tens of picoseconds
between runs of nearly the same RTL, because a change in one unit moves the
area recovery of the others. The same area rework, synthesized again before
the changes below, gave AP-full -64.9 ps and AP-lite -11.4 ps in the IFFT's
rotators, which were then given registered pre-adds and carry-save sums.
On the RTL with the matcher's one-writer rebuild and the ranging-integrity
checks (commit fd96064) both builds meet the clock with no failing endpoint
(AP-full +45.6 ps, AP-lite +19.0 ps). The same RTL with the release's
version constant (commit 1a79129) gave AP-lite -213.3 ps
and 10 failing endpoints. In the IFFT's stage 8 the ``j b`` decode came from
a position counter bit with a fan-out of 52 ahead of the butterfly and the
rotator's pre-add, and in the detector the shift by the chain's size sat
ahead of the super-block pick. The decode now has a register of its own,
formed from the next position, and the detector's head block is registered
during the peak product. Both builds then meet with no failing endpoint
(commit 0f1a43a: AP-full +67.6 ps and 87,149 cells, AP-lite +45.2 ps and
68,930 cells). This is the RTL of release 1.1.

The area rework took AP-full from 100,030 to 85,338 cells (target under
80,000, missed) and AP-lite from 88,544 to 67,932. The matcher's rebuild,
the IFFT's timing fixes and the integrity checks then took AP-full to
87,149 cells, 14,083 register bits and 358.6 kbit (still missed), and
AP-lite to 68,930 cells and 273.1 kbit. The third area plan's counter
file and the IFFT's short lines in flops, with the first part of the
matcher's slot store, took AP-full to 83,172 cells, 13,319 register bits
and 358.6 kbit, and AP-lite to 66,916 cells and 273.1 kbit (commit
0a4625d, still missed). On commit 7106105 AP-full missed setup by 2.1 ps
in the stage-10 rotator's k1 product, whose two halves were multiplied and
joined in one step. Every rotator now registers the two halves apart and
joins them in the sum that follows, with the output unchanged bit for bit,
and both builds meet (AP-full +43.2 ps, AP-lite +42.8 ps). The matcher's slot
words then moved into the slot store with the pass pipeline, which took
AP-full to 81,541 cells (commit 9c29827). A second attempt on the matcher's
emitter and data port and on the host's counter file, with two timing fixes
at the matcher's outcome and averaging ports, took AP-full to 80,817 cells,
12,803 register bits and 358.6 kbit with +38.2 ps, and AP-lite to 65,456
cells, 273.1 kbit and +99.5 ps (commit f96cec6, still missed). The table
gives each unit of AP-full from ``make synth`` on release 1.0, on commit
068175d, on release 1.1 (commit 0f1a43a), on commit 0a4625d and on commit
f96cec6, against the allocation of the current area plan.

.. list-table:: AP-full per unit: cells / register bits / macro kbit
   :header-rows: 1

   * - Unit
     - Release 1.0
     - Area rework
     - Release 1.1
     - Commit 0a4625d
     - Commit f96cec6
     - Allocation (cells)
   * - Time base
     - 7,044 / 1,753 / 4.0
     - 5,210 / 976 / 5.4
     - 5,191 / 982 / 5.4
     - 4,632 / 822 / 5.4
     - 4,586 / 822 / 5.4
     - 4,500
   * - Ingest
     - 12,054 / 1,973 / 128.0
     - 10,908 / 1,659 / 130.9
     - 10,979 / 1,659 / 130.9
     - 9,856 / 1,441 / 130.9
     - 9,857 / 1,441 / 130.9
     - 10,400
   * - IFFT
     - 29,408 / 3,837 / 69.8
     - 25,407 / 2,861 / 68.6
     - 26,198 / 2,943 / 68.6
     - 26,652 / 3,440 / 65.8
     - 26,782 / 3,439 / 65.8
     - 27,100
   * - CIR power
     - 3,018 / 567 / 50.9
     - 3,026 / 567 / 50.9
     - 3,027 / 567 / 50.9
     - 3,064 / 567 / 50.9
     - 3,043 / 567 / 50.9
     - 3,100
   * - First-path detector
     - 2,376 / 409 / 0
     - 2,251 / 410 / 0
     - 2,911 / 488 / 0
     - 2,912 / 488 / 0
     - 2,895 / 488 / 0
     - 2,950
   * - Refinement
     - 9,064 / 1,604 / 8.0
     - 6,708 / 1,064 / 9.4
     - 6,744 / 1,067 / 9.4
     - 6,682 / 1,067 / 9.4
     - 6,748 / 1,067 / 9.4
     - 6,800
   * - Divider
     - 734 / 104 / 0
     - 722 / 104 / 0
     - 729 / 104 / 0
     - 713 / 104 / 0
     - 734 / 104 / 0
     - 750
   * - Scheduler
     - 3,026 / 548 / 77.0
     - 3,262 / 454 / 69.0
     - 3,213 / 454 / 69.0
     - 3,133 / 454 / 69.0
     - 3,288 / 453 / 69.0
     - 3,250
   * - Matcher
     - 20,909 / 3,208 / 12.0
     - 16,645 / 3,141 / 12.0
     - 16,192 / 3,351 / 13.4
     - 14,090 / 2,623 / 14.9
     - 11,593 / 2,174 / 14.9
     - 8,500
   * - RTT and averaging
     - 4,841 / 851 / 8.0
     - 4,857 / 851 / 8.0
     - 5,166 / 850 / 8.0
     - 4,779 / 788 / 8.0
     - 4,797 / 788 / 8.0
     - 5,100
   * - Host
     - 6,409 / 1,697 / 1.4
     - 5,214 / 1,124 / 2.9
     - 5,667 / 1,441 / 2.9
     - 5,531 / 1,348 / 4.3
     - 5,351 / 1,283 / 4.3
     - 4,300
   * - Top
     - 1,147 / 177 / 0
     - 1,128 / 177 / 0
     - 1,132 / 177 / 0
     - 1,128 / 177 / 0
     - 1,143 / 177 / 0
     - 1,150
   * - Total
     - 100,030 / 16,728 / 359.1
     - 85,338 / 13,388 / 357.1
     - 87,149 / 14,083 / 358.6
     - 83,172 / 13,319 / 358.6
     - 80,817 / 12,803 / 358.6
     - 77,900

``make pnr`` is not run in CI. It synthesizes each build whole and flat from
the same constraints and takes it through the stock OpenROAD-flow-scripts
with ``syn/config.mk`` to a routed GDS. Setup and hold are repaired after
the clock tree and again on global-route parasitics, with 10 ps of hold
margin and, from commit 7d7bb31 on, 50 ps of setup margin. Slew and
capacitance are then repaired once more where a violation is found
(``syn/grt_repair.tcl``), because a hold buffer can land in front of a wide
net. Every port but the clock carries both a minimum and a maximum input or
output delay in ``syn/constraints.sdc``, so hold is timed at the ports too.
The power grid of ``syn/pdn.tcl`` gives each RAM macro its own M5 straps,
because the narrowest macro can fall between two pairs of the core mesh. The
routed netlist is then timed with its extracted parasitics at the WC and BC
corners by ``syn/corner_slack.tcl``, ``syn/route_check.tcl`` counts the
signal nets of the final database that have no wire, and a summary per build
(slack per corner, DRC count, unrouted nets, instances off the power grid,
cells, area, macros and run time) is written to
``build/pnr/<top>/summary.txt``. The target fails on any router DRC
violation, unrouted net, instance off the power grid or negative slack, and
on a report or a section it cannot read. ``make pnr-report-NAME`` reads a
finished layout again. ``make pnr-units`` lays out each unit alone in the
same way, at its build's parameters, through the wrapper described below.
Unit ports carry the top-level port delays, so paths between units are timed
only by the whole build. The averaging unit and the host are laid out alone
in a core at 25% utilization instead of 40%, because the averaging unit's 42
um macro does not fit the smaller core and the host's edge has too few pin
positions for its ports.

``make equiv-NAME`` proves the synthesized and the routed netlist of a
layout equal to its RTL, with the hints that synthesis writes for its clock
gates, from a reset with ``rst_n`` low for one cycle. ``make
equiv-synth-NAME`` proves the netlist of ``make synth`` alone in the same
way, and ``make equiv-top-BUILD`` proves the top's own logic (see below).
Each proof has a wall-clock budget of ``EQUIV_WALL_S`` seconds (900 by
default), and a proof that runs out of it fails. ``EQUIV_PARALLEL=1``
proves the two netlists of a layout at once, which halves the wall time of
a long budget. ``EQUIV_THREADS`` sets the checker's search threads for each
netlist. Left empty, the checker takes several cores for each proof, so set
it when layouts or simulations share the machine.

``make gate`` runs the synthesized netlist of each build from ``make
synth`` on the simulator, with the ASAP7 cell models and the macro models,
in two tests. The first starts every register of the netlist unknown (four
states) and checks that the control outputs in the table below are known
for 64 cycles after reset. The second is the responder exchange of the
top-level suite (``top_full_responder_exchange`` and its AP-lite twin). It
runs three exchanges of one session at 64 points, the smallest size of the
specification, checks every record against the Python model and the port
rules of the testbench on every cycle, and fails unless at least one
exchange completes its measurement. The exchange starts the netlist from a
random two-state power-up state drawn from the seed, as silicon does.
Datapath registers have no reset, so a netlist started from x would turn
their unknown values into unknown control where the RTL picks a branch.
Both tests run on seed 2 (``GATE_SEED``), because the channels of seed 1
give three invalid measurements in the RTL as well, which leaves no time to
check. Each test stops after ``GATE_WALL_S`` seconds (7,200 by default) and
then fails. Verilator was tried first and had not finished building a
netlist after an hour.

``make gate-routed`` runs the same two tests on the final netlist of each
build from ``make pnr`` (``6_final.v``), with its clock tree, repair buffers
and tie cells. That netlist leaves out the tap, fill and decap cells, which
have no logic. The cells run without delays in both targets, so the tests
check what the netlist computes, and its timing is left to the corner
timing of the layout.

.. list-table::
   :header-rows: 1

   * - Control output
     - Builds
   * - ``mac_req_valid``, ``mac_txd_ready``, ``mac_rx_ready``
     - both
   * - ``s_axil_awready``, ``s_axil_wready``, ``s_axil_bvalid``,
       ``s_axil_arready``, ``s_axil_rvalid``
     - both
   * - ``irq``
     - both
   * - ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``
     - AP-full

The port rules of the testbench check the control outputs from the first
clock edge that samples ``rst_n`` low. The testbench drives ``rst_n`` low at
the instant of the first rising edge, and a netlist's flops sample the
reset there before it has reached them, so their outputs are legitimately
unknown until the next edge. The cycle numbering that the models use is
unchanged.

The layout figures below were measured on commit dec7997, whose RTL is that
of commit 0f1a43a, the RTL of release 1.1, with the layout settings and power
grid described above. Each build was synthesized with four threads and laid
out with eight (the defaults), one build at a time, on a machine that was
also running unit layouts and proofs. The equivalence row names its own
commit.

.. list-table::
   :header-rows: 1

   * - Figure
     - AP-full
     - AP-lite
     - Make target
   * - Setup slack at WC / BC
     - +256.0 ps / +606.7 ps, no failing endpoint
     - +201.0 ps / +554.6 ps, no failing endpoint
     - ``make pnr``
   * - Hold slack at WC / BC
     - +33.6 ps / +10.1 ps, no failing endpoint
     - +36.2 ps / +10.1 ps, no failing endpoint
     - ``make pnr``
   * - Router DRC violations, unrouted nets, antenna violations
     - 0, 0 of 115,130 signal nets, 0
     - 0, 0 of 87,710 signal nets, 0
     - ``make pnr``
   * - Instances off the power grid
     - 0
     - 0
     - ``make pnr``
   * - Standard cells after synthesis (flat) and after layout, with tap
       cells and repair buffers
     - 87,111 and 116,253
     - 68,556 and 88,523
     - ``make pnr``
   * - Standard-cell, macro and core area, utilization
     - 14,250, 16,522 and 71,377 um2, 43.1%
     - 10,933, 13,051 and 56,364 um2, 42.6%
     - ``make pnr``
   * - Macros
     - 69
     - 69
     - ``make pnr``
   * - Run time of the layout flow, without synthesis and corner timing
     - 4 min 47 s
     - 4 min 23 s
     - ``make pnr``
   * - Equivalence of the routed netlist with the RTL, without the reset
       named (layout of the RTL of commit 79bbff7)
     - not proved: the budget ran out (2,395 s)
     - not proved: the budget ran out (2,101 s)
     - the script of ``make equiv-NAME`` on the routed netlist alone, with 2,400 s (AP-full) and 2,100 s (AP-lite) budgets

The layout slack is timed with the extracted parasitics of the final
layout, one SPEF for both corners, and with the 50 ps setup and 10 ps hold
uncertainty of the constraints kept after the clock tree is built.
Both builds end with +10.1 ps of hold slack at BC, just above the 10 ps
margin that the repair aims at.

The gate-level and equivalence figures below were measured on the RTL of
commit b542d68, with the netlists of ``make synth`` (98,537 standard cells
on AP-full and 86,431 on AP-lite), the tests and make include of commit
e564f6e for ``make gate`` and of commit 541320e for the equivalence runs,
on a machine shared with other jobs.

.. list-table::
   :header-rows: 1

   * - Figure
     - AP-full
     - AP-lite
     - Make target
   * - Reset from an unknown state, control outputs known for 64 cycles
     - passed, 12 outputs, 14 s
     - passed, 9 outputs, 14 s
     - ``make gate``
   * - Responder exchange from a random two-state start (seed 2)
     - passed: 3 completed measurements matched the model, no port-rule
       error, 44.8 us simulated in 17 min
     - passed: 3 completed measurements matched the model, no port-rule
       error, 44.6 us simulated in 17 min
     - ``make gate``
   * - Equivalence of the synthesized netlist, reset named
     - not proved: the 1,200 s budget ran out, 2,058 registers without a
       partner
     - not proved: the 1,200 s budget ran out, 103,543 compare points
       undecided
     - ``make equiv-synth-NAME EQUIV_WALL_S=1200``
   * - Equivalence of the synthesized netlist, reset named, registers with
       no reset chosen after it
     - not run, for lack of time
     - not proved: the 1,200 s budget ran out, 103,543 compare points
       undecided
     - ``make equiv-synth-swr_ftm_lite EQUIV_WALL_S=1200 EQUIV_UNSET_REGISTERS=chosen_after_reset``
   * - Equivalence of the routed netlist, reset named
     - not run: no synthesized netlist was proved, and a layout takes 25 to
       55 minutes
     - not run, as for AP-full
     - ``make equiv-NAME`` after ``make pnr-NAME``

Each gate-level run was compared with the RTL running the same test on the
same seed. Every AXI4-Lite transfer (time, address and data) and every ring
write logged by the testbench matched, on seed 2 and on seed 1. On seed 1
both netlists also passed the exchange as it then stood (51.9 us simulated
in 26 minutes each), but its three records were invalid measurements in the
RTL as well, which is why the test now requires a completed measurement and
runs on seed 2. The earlier runs from x had been compared with the exchange
of the top-level suite, which runs after five other tests and completed one
of its three measurements. The test run alone on the RTL from time zero
gives three invalid records on seed 1, so the 160-cycle lag seen then may
come from that comparison as much as from x in the unreset datapath
registers. The exchange from x was not run again.

The gate-level runs of release 1.1 used commit dec7997, whose RTL is that of
commit 0f1a43a, with seed 2. ``make gate-routed`` ran on the final netlists
of the layouts in the table above. ``make gate`` ran on the netlists of
``make synth`` from the same commit (87,149 standard cells on AP-full and
68,930 on AP-lite). Three simulations ran at once, each on one core of a
machine that was also running unit layouts and proofs.

.. list-table::
   :header-rows: 1

   * - Figure
     - AP-full
     - AP-lite
     - Make target
   * - Reset from an unknown state, routed netlist, control outputs known
       for 64 cycles
     - passed, 12 outputs, 15 s
     - passed, 9 outputs, 15 s
     - ``make gate-routed``
   * - Responder exchange from a random two-state start, routed netlist
     - passed: 3 records matched the model (1 completed measurement, 2
       invalid), no port-rule error, 50.8 us simulated in 8 min 26 s
     - passed: 3 records matched the model (1 completed measurement, 2
       invalid), no port-rule error, 50.6 us simulated in 6 min 18 s
     - ``make gate-routed``
   * - Reset from an unknown state, synthesized netlist
     - passed, 12 outputs, 15 s
     - passed, 9 outputs, 10 s
     - ``make gate``
   * - Responder exchange from a random two-state start, synthesized
       netlist
     - passed: the same 3 records matched the model, no port-rule error,
       50.8 us simulated in 7 min 56 s
     - passed: the same 3 records matched the model, no port-rule error,
       50.6 us simulated in 7 min 11 s
     - ``make gate``

The test alone on the RTL of the same commit, from time zero on seed 2,
gives the same three records (one completed measurement and two invalid)
at the same simulated end (50.8 us on AP-full, 50.6 us on AP-lite). Every
AXI4-Lite transfer (time, address and data) and every ring burst that the
testbench logged in the routed and the synthesized runs matched the RTL run
line for line (795 lines on AP-full with 3 ring bursts, 746 on AP-lite).
The channels of seed 2 now give two invalid measurements of three in the
RTL as well, where the RTL of commit b542d68 completed all three, so the
exchange checks one arrival time on this RTL.

Synthesis gates the clock of register banks that share an enable with the
library's ICG cell, in ``make synth`` and ``make pnr`` alike
(``SWR_CLOCK_GATING=0`` turns it off). The ASAP7 platform of the layout flow
bars these cells, so the gated runs allow them. Before the gated cell counts
were relied on, two units were laid out gated and proved. The layouts of
the detector and the host alone built the clock tree through the gates,
routed with no DRC violation, and met setup and hold at WC and BC (worst
slow-corner slack +199 ps and +150 ps). Their proofs then showed the gated
synthesized netlist and the routed netlist of each unit equal to its RTL,
with the synthesis hints. Every unit layout in the table below is gated
in the same way.
The equivalence check holds the netlist to every value that an x of the RTL
can take.

Every equivalence proof of a whole build has run out of its budget (see the
known-issues list), and the requirements allow a block of over 40,000 cells
to be signed off unit by unit from one configuration and SDC. Equivalence
is therefore signed off in two parts. Each unit is laid out alone and its
synthesized and routed netlists are proved equal to its RTL, and the top's
own logic is proved with every unit as a black box.

A unit laid out alone would take its interface ports at the interfaces'
default parameters, which drops the logic behind the wider record fields.
Each unit is therefore laid out through a wrapper that
``scripts/unit_wrapper.py`` writes into the layout's folder at make time.
The script reads the build as slang elaborates it, instantiates the unit's
interfaces with the parameters and types that ``swr_core`` gives them in
that build, instantiates the unit with the core's parameters, and brings
every signal of each modport out as a flat port. It stops on anything it
cannot map. The wrapper is named after the unit and its build
(``swr_ingest_full``, ``swr_ingest_lite``), and ``make pnr-NAME`` and ``make
equiv-NAME`` take that name. Before synthesis the wrapper is linted with
Verilator (``-Wall``) and slang, with the waivers of
``scripts/unit_wrapper.vlt``: interface signals that only the unit's partner
in the core reads, package constants of other units, and the units' own
port name ``abort``. ``make wrap-check`` writes and lints every wrapper and
compares its ports with two references. Against the unit's black box in a
reference of the build, which keeps every port bit at the width that the
core gives it, every wrapper port must match in name, direction and width.
Against the unit's ports in the hierarchical netlist of ``make synth``, no
port may differ in direction or be wider than the wrapper's, because
synthesis removes unused bits there. On commit dec7997, which holds the
RTL of release 1.1, all 20 wrappers passed both comparisons.

AP-lite instantiates the time base, the CIR power unit, the detector and
the refinement exactly as AP-full does, which the wrapper script checks, so
one layout (``NAME_full``) serves both builds. The divider and the averaging
unit are in AP-full only. The ingest, the IFFT, the scheduler, the matcher
and the host are laid out once per build. Every unit is laid out at its
build size, because none is over 40,000 cells. ``make pnr-units`` runs the
22 layouts, the ingest's parts included (see below), smallest first.

``make equiv-top-BUILD`` proves the top's own logic: ``swr_core`` and the
build top outside the units, which is the averaging unit's sequential
multiplier and the glue in AP-full, and the averaging tie-offs and the glue
in AP-lite. Synthesis reads the build with the 11 units of AP-full (9 of
AP-lite) as black boxes, each named by its parameter values, and the
reference keeps the same boxes, so the proof compares the boxes at their
pins. Only the synthesized netlist is proved, because a layout of the glue
alone would need an abstract of every unit.

The figures below were measured on the RTL of release 1.1 (commit
0f1a43a). The unit layouts and their proofs ran on commit 30a4cfc, except
the AP-full layouts of the IFFT and the matcher and the two proofs of the
top's own logic, which ran on commit dec7997. The two commits lay out and
prove in the same way, and 30a4cfc only adds ``EQUIV_THREADS``. Each unit
was laid out by its own ``make pnr-NAME``, one layout at a time, with three
layout threads and two synthesis threads (``PNR_CORES=3 SYNTH_THREADS=2``,
and four layout threads for the IFFT and the matcher of AP-full). Each was
then proved by ``make equiv-NAME`` with the default budget of 900 s and one
or two checker threads (``EQUIV_THREADS=1`` or ``2``). The ingest, whose
proofs ran out, was proved a second time with ``EQUIV_WALL_S=3600
EQUIV_PARALLEL=1 EQUIV_THREADS=1``. The machine was shared with the
whole-build layouts and gate-level runs of the same release.

.. list-table:: Units laid out alone through their wrappers, RTL of release 1.1
   :header-rows: 1

   * - Unit
     - Build
     - Parameters
     - Cells after synthesis / after layout
     - Worst setup / hold slack at WC (ps)
     - Worst setup / hold slack at BC (ps)
     - DRC violations, unrouted nets
     - Equivalence, synthesized and routed netlist
   * - Divider (``swr_divider_full``)
     - AP-full
     - 48, 32 and 48 bits
     - 1,103 / 1,453
     - +405.7 / +29.5
     - +1,084.4 / +23.6
     - 0, 0 of 1,489
     - proved, 2 s and 3 s
   * - First-path detector (``swr_fp_detect_full``)
     - AP-full and AP-lite (``_full`` layout)
     - none
     - 3,051 / 4,558
     - +396.2 / +29.9
     - +685.7 / +11.3
     - 0, 0 of 4,966
     - proved, 7 s and 6 s
   * - CIR power (``swr_cir_power_full``)
     - AP-full and AP-lite (``_full`` layout)
     - none
     - 3,046 / 6,239
     - +657.8 / +53.1
     - +1,200.3 / +18.5
     - 0, 0 of 5,515
     - proved, 7 s and 8 s
   * - Scheduler (``swr_sched_full``)
     - AP-full
     - 256 sessions, 256 wheel slots, initiator
     - 3,117 / 6,054
     - +87.2 / +64.0
     - +653.1 / +25.1
     - 0, 0 of 5,173
     - proved, 7 s and 7 s
   * - Scheduler (``swr_sched_lite``)
     - AP-lite
     - 64 sessions, 256 wheel slots, responder only
     - 2,825 / 5,793
     - +73.0 / +60.0
     - +613.6 / +12.5
     - 0, 0 of 5,304
     - proved, 7 s and 7 s
   * - RTT and averaging (``swr_rtt_avg_full``)
     - AP-full
     - none
     - 5,295 / 8,150
     - +94.1 / +27.6
     - +674.8 / +20.1
     - 0, 0 of 8,020
     - proved, 10 s and 9 s
   * - Time base (``swr_timebase_full``)
     - AP-full and AP-lite (``_full`` layout)
     - none
     - 5,237 / 9,672
     - +170.3 / +45.5
     - +611.8 / +16.7
     - 0, 0 of 9,932
     - proved, 7 s and 9 s
   * - Host (``swr_host_full``)
     - AP-full
     - 4 chains, 2048 points, 256 sessions, initiator, averaging, ring
     - 5,940 / 10,823
     - +211.3 / +44.9
     - +643.5 / +12.9
     - 0, 0 of 11,459
     - proved, 13 s and 12 s
   * - Host (``swr_host_lite``)
     - AP-lite
     - 2 chains, 1024 points, 64 sessions, responder only, result FIFO
     - 5,670 / 10,005
     - +258.3 / +55.1
     - +658.0 / +19.0
     - 0, 0 of 10,129
     - proved, 12 s and 14 s
   * - Refinement (``swr_refine_full``)
     - AP-full and AP-lite (``_full`` layout)
     - none
     - 6,741 / 11,222
     - +291.9 / +36.3
     - +736.3 / +11.4
     - 0, 0 of 11,526
     - proved, 9 s and 11 s
   * - Ingest (``swr_ingest_full``)
     - AP-full
     - 4 chains, 2048 points, 160 MHz
     - 11,291 / 19,643
     - +413.8 / +43.2
     - +1,073.3 / +14.5
     - 0, 0 of 18,923
     - not proved: both ran out of 900 s (893 s and 894 s) and of 3,600 s (3,521 s and 3,546 s), exit 2
   * - Ingest (``swr_ingest_lite``)
     - AP-lite
     - 2 chains, 1024 points, 80 MHz
     - 11,443 / 20,501
     - +189.3 / +38.7
     - +939.2 / +11.8
     - 0, 0 of 18,047
     - not proved: both ran out of 900 s (894 s and 893 s) and of 3,600 s (3,548 s and 3,575 s), exit 2
   * - Matcher (``swr_matcher_full``)
     - AP-full
     - 256 sessions, initiator
     - 16,552 / 22,662
     - +75.2 / +42.3
     - +501.2 / +15.8
     - 0, 0 of 21,522
     - proved, 36 s and 45 s
   * - Matcher (``swr_matcher_lite``)
     - AP-lite
     - 64 sessions, responder only
     - 10,761 / 15,205
     - +129.0 / +37.6
     - +529.8 / +13.5
     - 0, 0 of 14,507
     - proved, 28 s and 32 s
   * - IFFT (``swr_ifft_full``)
     - AP-full
     - 2048 points
     - 26,255 / 31,784
     - +174.7 / +43.3
     - +583.2 / +12.6
     - 0, 0 of 33,578
     - proved, 68 s and 63 s
   * - IFFT (``swr_ifft_lite``)
     - AP-lite
     - 1024 points
     - 21,554 / 26,240
     - +293.0 / +48.6
     - +616.0 / +14.4
     - 0, 0 of 27,625
     - proved, 33 s and 31 s

Cells after layout include tap cells, buffers and repair cells. Slack is
the worst of the routed netlist with its extracted parasitics. A proof
passes only with exit 0, and each starts from a reset with ``rst_n`` low
for one cycle. It pairs registers freely rather than one to one, lets the
RTL's registers that the reset leaves unset start in whatever state serves
the match, and takes a library clock gate for the enable of its flops. The
proof times are the checker's own, without the reference.

Every layout but one passed its target, with no DRC violation, no unrouted
net and positive setup and hold slack at both corners. The CIR power unit
meets all of these too, but ``make pnr-swr_cir_power_full`` fails the
maximum-slew check on 6 pins (worst 543.7 ps against the 320 ps limit).
All 6 are buffers that the hold repair after global routing placed on
address bits of the power RAM, and each drives the address pins of nine to
twelve macros. The buffers change no logic, and both proofs of the unit passed.
After the release the design rules are repaired again after that hold
repair (commit 6b4506d). The unit's layout then passes with no slew
violation (worst slew 260 ps), 6,245 cells, 0 of 5,521 nets unrouted, no
DRC violation, setup and hold slack of +658.8 and +53.1 ps at WC and
+1,199.3 and +16.3 ps at BC, and both proofs pass (13 s and 11 s). The
divider's layout, which has no violation for the repair to find, came out
as before.

Every unit of both builds but the ingest was proved, synthesized and
routed, within the 900 s budget. The longest of these proofs were the
IFFT's, at 2048 points in AP-full and 1024 points in AP-lite, and the
matcher's at 256 sessions with the initiator role.

The ingest was not proved whole in either build. With the 900 s budget,
all four of its proofs ran out (exit 2) with no relation found between the
registers, and with ``u_coef.sin_base1`` and ``u_walk.psi_octant`` among
the suspects. They ran out again with 3,600 s each, and the synthesized
AP-full netlist ran out of 900 s with
``EQUIV_UNSET_REGISTERS=chosen_after_reset`` as well. No run was found in
which the two designs differ at a port.

The ingest is therefore proved by its parts, as the builds are by their
units. ``make pnr-units`` also lays out each of its five parts alone,
through a wrapper that ``scripts/unit_wrapper.py`` writes as for a unit
(the script looks one level below the core for a part). The parts are the
admission (``swr_ingest_admit``), the walk (``swr_ingest_walk``), the
coefficients with both tables (``swr_ingest_coef``), the multiplier
(``swr_ingest_cmul``) and the output (``swr_ingest_out``). ``make
equiv-NAME`` proves each part, synthesized and routed. ``make
equiv-top-swr_ingest_BUILD`` proves the ingest's own logic (the backlog and
flag queues, the high-water mark and the descriptor read) with the five
parts as black boxes. As for the top, only its synthesized netlist is
proved. Only the admission differs between the builds, so the AP-full
layouts of the other four parts serve AP-lite too. ``make wrap-check``
compares each part's wrapper with the part's black box in a reference of
the ingest.

The coefficient part showed why the whole proofs ran out. Its octant sine
table leaves the entries past 128 open, the reference writes them as x,
and the proofs hold the netlist to every value that an x can take. In the
ingest only the walk's folded index (0 to 128) reaches the table, but a
proof of the whole ingest would have to find that invariant of the walk's
phase registers. Alone, the part has its index as a port, and the proof of
its synthesized netlist ran out of 900 s (exit 2) with ``sin_base1`` among
the suspects. This part's proofs therefore let an x of the RTL take any
value (``EQUIV_GOLDEN_X_swr_ingest_coef`` in the make include), which the
checker names in its verdict, and every other proof keeps the stricter
rule. The assertion ``a_octant_folded`` of the
ingest's checker holds the walk's index to 128 or less whenever it issues
a tone. ``make test-ingest_unit`` passed with it (9 tests), and it failed
on a copy of the RTL whose walk skipped the fold. The whole AP-full ingest
was also laid out again (the same 11,291 and 19,643 cells and slack as in
the table above) and proved with every x of the RTL free to take any value
(``EQUIV_GOLDEN_X=dont_care``), in 149 s and 131 s, which confirms the
cause. That run lets every x of the ingest
take any value, not only the table's, so the parts remain the sign-off.

The parts were laid out and proved on the RTL of commit b9258d4, one run
at a time, with ``PNR_CORES=2 SYNTH_THREADS=2 EQUIV_THREADS=2`` and the
default budget of 900 s, on a machine shared with other layouts and
proofs. The make include of commits 6f5f6b4 to fd5d1e4 lays out and proves
the parts alike, except for the coefficient part's x rule that 18bd003
adds. The table gives the times of the first passing proofs. On commit
f565201 all 14 proofs were repeated on the same layouts and passed again,
in 2 to 11 s each.

.. list-table:: The ingest's parts laid out alone, RTL of commit b9258d4
   :header-rows: 1

   * - Part
     - Build
     - Cells after synthesis / after layout
     - Worst setup / hold slack at WC (ps)
     - Worst setup / hold slack at BC (ps)
     - DRC violations, unrouted nets
     - Equivalence, synthesized and routed netlist
   * - Walk (``swr_ingest_walk_full``)
     - AP-full and AP-lite
     - 1,608 / 3,304
     - +671.1 / +48.8
     - +790.8 / +19.1
     - 0, 0 of 2,912
     - proved, 6 s and 6 s
   * - Output (``swr_ingest_out_full``)
     - AP-full and AP-lite
     - 1,706 / 6,756, and 25 RAM macros
     - +420.7 / +57.4
     - +681.3 / +20.6
     - 0, 0 of 3,895
     - proved, 4 s and 4 s
   * - Admission (``swr_ingest_admit_full``)
     - AP-full
     - 2,040 / 3,362
     - +261.1 / +24.6
     - +594.0 / +12.9
     - 0, 0 of 3,160
     - proved, 5 s and 4 s
   * - Admission (``swr_ingest_admit_lite``)
     - AP-lite
     - 2,164 / 3,540
     - +220.1 / +22.0
     - +576.4 / +12.1
     - 0, 0 of 3,327
     - proved, 4 s and 4 s
   * - Coefficients (``swr_ingest_coef_full``)
     - AP-full and AP-lite
     - 2,728 / 3,311
     - +200.2 / +23.8
     - +921.1 / +17.6
     - 0, 0 of 3,371
     - proved with the RTL's x as don't-care, 19 s and 21 s
   * - Multiplier (``swr_ingest_cmul_full``)
     - AP-full and AP-lite
     - 3,041 / 3,868
     - +447.4 / +39.0
     - +834.6 / +16.7
     - 0, 0 of 4,467
     - proved, 7 s and 5 s
   * - The ingest's own logic (``make equiv-top-swr_ingest_full``)
     - AP-full
     - 593, not laid out
     - not laid out
     - not laid out
     - not laid out
     - proved, 4 s (synthesized netlist only)
   * - The ingest's own logic (``make equiv-top-swr_ingest_lite``)
     - AP-lite
     - 593, not laid out
     - not laid out
     - not laid out
     - not laid out
     - proved, 4 s (synthesized netlist only)

Every part routed with no DRC violation and no unrouted net, and met setup
and hold at both corners. The output part fails its maximum-slew check on
one pin (341.6 ps against the 320 ps limit), as the CIR power unit does.
The hold repair after global routing placed a buffer on bit 0 of the
record address, and it drives that pin of 8 record RAM tiles. The
ingest's own logic holds 146 register bits and the backlog RAM, which the
proof compares at its pins with the five parts.

.. list-table:: The top's own logic with the units as black boxes, commit dec7997
   :header-rows: 1

   * - Build
     - Black boxes
     - Cells / register bits after synthesis
     - Equivalence of the synthesized netlist
   * - AP-full
     - 11 (every unit and the divider)
     - 1,128 / 177
     - proved, 3 s
   * - AP-lite
     - 9 (no divider and no averaging unit)
     - 24 / 0
     - proved, 1 s

The AP-full glue is mostly the averaging unit's sequential multiplier,
which holds all 177 register bits. The rest, in both builds, holds the PHY
and MAC ports off during the reset sweep and routes IFFT blocks to the
power unit or the refinement. The checker notes that a box's name cannot
carry the type parameter of the host's ``xrec`` interface. The proof still
compares the host's box at its pins.

Not signed off: the layout of the glue and of the ingest's own logic,
which were proved only as synthesized, and the whole builds as routed, whose proofs run out (see the known-issues list). The whole builds
were laid out again on the RTL of release 1.1, and their routed netlists
passed the gate-level tests. The proofs unit by unit hold each unit's own
layout, not the whole build's layout, in which the same RTL is synthesized
and placed again.

Units changed after release 1.1
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

After release 1.1 the area rework changed the RTL of the host (the new
counter file and its registers), the IFFT (the delay lines of 4 and 8
samples and the rotator product), the time base, the ingest's admission and
own logic, the averaging unit, the matcher and the core. The table below
compares each unit, with every module, interface and package that it
reaches through its instances, imports and types, against the RTL of
release 1.1 (commit 0f1a43a), on which the units were signed off, and
against the RTL of commit b9258d4, on which the ingest's parts were signed
off. The files were compared without their comments. ``swr_pkg`` gained the
counter event types and lost the matcher's counter record, and
``swr_reg_pkg`` lost the count of unit counters. Only the units that
changed anyway use those names, so a unit marked "package only" elaborates
exactly as before.

.. list-table:: RTL of each unit against the two signed-off commits
   :header-rows: 1

   * - Unit or part
     - Against commit 0f1a43a
     - Against commit b9258d4
     - Laid out and proved again
   * - Divider, the ingest's multiplier
     - same
     - same
     - no
   * - First-path detector, CIR power, scheduler, refinement
     - package only
     - same
     - no
   * - The ingest's walk and coefficients
     - package only
     - same
     - no
   * - The ingest's output
     - package only
     - same
     - yes, because its layout of commit b9258d4 failed its slew check
   * - The ingest's admission and own logic
     - changed
     - changed
     - yes
   * - Time base (with the frame table)
     - changed
     - changed
     - yes
   * - RTT and averaging
     - changed
     - changed
     - yes
   * - Host (with the new counter file)
     - changed
     - changed
     - yes
   * - IFFT (stage, twiddle and twiddle multiplier)
     - changed
     - changed
     - yes
   * - Matcher
     - changed
     - changed
     - yes, on its final RTL (see Runs of release 1.2)
   * - The core and both build tops
     - changed
     - changed
     - yes, the core's own logic and both builds whole (see Runs of
       release 1.2)

The table gives the first pass, before the matcher's RTL was final. Every
unit was laid out and proved again for release 1.2 where its RTL changed
after ce36369 or its last layout predates the repair step after global
routing, as Runs of release 1.2 gives. The changed units were laid out and
proved on commit ce36369, each by its
own ``make pnr-NAME`` and then ``make equiv-NAME`` with the default budget
of 900 s, and the ingest's own logic by ``make equiv-top-swr_ingest_BUILD``.
Every run used ``PNR_CORES=2 SYNTH_THREADS=2 EQUIV_THREADS=2``, at most
two runs at a time, on a machine shared with other jobs. The time base and
the ingest's output serve both builds, which the wrapper script checked
again.

.. list-table:: Changed units laid out alone, RTL of commit ce36369
   :header-rows: 1

   * - Unit or part
     - Build
     - Cells after synthesis / after layout
     - Worst setup / hold slack at WC (ps)
     - Worst setup / hold slack at BC (ps)
     - DRC violations, unrouted nets, slew and capacitance violations
     - Equivalence, synthesized and routed netlist
   * - Admission (``swr_ingest_admit_full``)
     - AP-full
     - 947 / 1,964, and 1 RAM macro
     - +266.7 / +16.8
     - +602.6 / +12.0
     - 0, 0 of 1,824, 0 and 0
     - proved, 3 s and 3 s
   * - Admission (``swr_ingest_admit_lite``)
     - AP-lite
     - 953 / 1,977, and 1 RAM macro
     - +223.6 / +24.6
     - +577.0 / +12.7
     - 0, 0 of 1,839, 0 and 0
     - proved, 4 s and 2 s
   * - The ingest's output (``swr_ingest_out_full``)
     - AP-full and AP-lite
     - 1,706 / 6,757, and 25 RAM macros
     - +420.7 / +57.4
     - +681.3 / +20.6
     - 0, 0 of 3,896, 0 and 0
     - proved, 3 s and 2 s
   * - Time base (``swr_timebase_full``)
     - AP-full and AP-lite
     - 4,581 / 8,044, and 2 RAM macros
     - +228.2 / +47.1
     - +584.6 / +19.7
     - 0, 0 of 8,329, 0 and 0
     - proved, 8 s and 8 s
   * - RTT and averaging (``swr_rtt_avg_full``)
     - AP-full
     - 4,984 / 7,730, and 1 RAM macro
     - +215.3 / +36.7
     - +665.5 / +17.3
     - 0, 0 of 7,608, 0 and 0
     - proved, 5 s and 5 s
   * - Host (``swr_host_lite``)
     - AP-lite
     - 5,675 / 9,752, and 3 RAM macros
     - +154.6 / +50.5
     - +653.0 / +14.3
     - 0, 0 of 9,700, 0 and 0
     - not proved: both ran out of 900 s (881 s and 892 s), exit 2
   * - Host (``swr_host_full``)
     - AP-full
     - 5,883 / 10,909, and 3 RAM macros
     - +156.6 / +43.4
     - +573.6 / +11.5
     - 0, 0 of 10,860, 0 and 0
     - not proved: both ran out of 900 s (891 s and 883 s), exit 2
   * - IFFT (``swr_ifft_lite``)
     - AP-lite
     - 21,868 / 26,186, and 7 RAM macros
     - +371.2 / +50.9
     - +661.0 / +11.6
     - 0, 0 of 27,728, 0 and 0
     - proved, 35 s and 31 s
   * - IFFT (``swr_ifft_full``)
     - AP-full
     - 26,763 / 32,217, and 9 RAM macros
     - +109.6 / +54.6
     - +642.4 / +11.5
     - 0, 0 of 33,629, 0 and 0
     - proved, 90 s and 47 s
   * - Whole ingest (``swr_ingest_full``)
     - AP-full
     - 10,201 / 17,325, and 29 RAM macros
     - +187.5 / +42.6
     - +964.4 / +13.7
     - 0, 0 of 15,908, 0 and 0
     - not run, the parts are the sign-off
   * - Whole ingest (``swr_ingest_lite``)
     - AP-lite
     - 10,193 / 16,596, and 29 RAM macros
     - +217.5 / +37.7
     - +962.8 / +12.6
     - 0, 0 of 16,589, 0 and 0
     - not run, the parts are the sign-off
   * - The ingest's own logic (``make equiv-top-swr_ingest_full``)
     - AP-full
     - 593, not laid out
     - not laid out
     - not laid out
     - not laid out
     - proved, 2 s (synthesized netlist only)
   * - The ingest's own logic (``make equiv-top-swr_ingest_lite``)
     - AP-lite
     - 593, not laid out
     - not laid out
     - not laid out
     - not laid out
     - proved, 3 s (synthesized netlist only)

Every layout passed its target: no DRC violation, no unrouted net, no
instance off the power grid, no slew or capacitance violation, and setup
and hold met at both corners. The repair step after global routing acted
on one layout. In the ingest's output it found the slew violation of
commit b9258d4 again (1 slew violation) and cleared it with one buffer, so
that part now passes, with 6,757 cells after layout against 6,756 before.
In every other layout the step found no violation and left the layout as
it was. In the finish report the worst slew slack of every layout is at
least 19% of its limit. The layout flows took from 1 min 1 s (the
admission of AP-full) to 5 min 33 s (the IFFT of AP-full).

The counter file moved the units' counters into the host, which is why the
time base and the admission are smaller than at release 1.1 and the host
larger. The whole ingest of each build was also laid out again, for the
timing of the paths between its parts, which the parts' layouts time only
against the port delays. Its proofs ran out at release 1.1 and were not
run again.

The host was not proved in either build. Both proofs of each build ran out
of the 900 s budget (exit 2) with no relation found between the registers.
The reference leaves one read of the counter file open. The file takes the
pending count of the row under its pointer from an array of 30 rows
(``taken = pending[pointer_q]`` in ``swr_host_counters``), and the 5-bit
pointer can name rows 30 and 31, which the reference writes as x. The proof holds the
netlist to every value that such an x can take, and the checker named the
file's first-stage registers among its suspects (``s1_valid_q`` in both
builds and ``s1_add_q`` in AP-lite). The pointer is reset and wraps after
row 29, so the read never passes the end after reset, but the proof would
have to find that invariant of the pointer. A copy of the RTL whose pending
array has 32 rows, the two past the end tied to zero, was laid out and
proved in the same way: both builds passed their layouts, and the four
proofs passed in 6 s to 7 s each. That copy is not the product, whose RTL is
unchanged, so the host stays not proved on commit ce36369.

Not run on commit ce36369: the matcher, the whole builds, the top's own
logic and the gate-level tests, whose RTL contains the matcher, and ``make
wrap-check``, which compares the wrappers with a synthesized whole build.
The units marked "same" or "package only" keep the layouts and proofs of
the tables above.

Mutants
-------

``dv/mutants/mutants.tsv`` is a table of deliberate test bugs: one-line RTL
faults drawn with ``shuf`` by ``scripts/mutants.py`` from a fixed list of
operators, half on control lines. A unit's rows are drawn once its own tests
pass, and the table is committed before any run. A row leaves the table only
if it does not build or its line is gone, and later draws only add rows.
``make mutants`` applies each fault to a copy of the repository and runs the
test named in its row, and ``make mutant-N`` runs row N alone. Survivors
that are equivalent at the unit's ports are listed with their reason in
``dv/mutants/waivers.tsv``.

Every row must stand on its line. The runner applies a row only where the
line named in the table holds the row's old text, and ``make mutants-check``
and ``make mutants-report`` fail on a row whose text has moved or is gone.
When RTL moves a row's text, you must move the row to its new line in the
same commit.

Outcomes
^^^^^^^^

A row is killed only when a check fails: an assertion of a test or of its
scoreboard, an assertion of a bound checker, or the cycle watchdog. A test
that stops for any other reason has not seen a wrong value, so the row then
fails the run as not killed by a check. The runner decides from two files of
the copy's run, the cocotb results file and the simulator's log
(``build/test/<test>/results.xml`` and ``sim.log``).

.. list-table::
   :header-rows: 1

   * - Outcome
     - What the runner reads
     - Verdict
   * - Killed by a checker
     - A run-time error line of the simulator's log whose source file lies
       under ``rtl/checkers/``. The runner stops the suite at the first
       such line.
     - pass
   * - Killed by a test
     - A ``testcase`` of the results file with a ``failure`` or ``error``
       element whose ``type`` is ``AssertionError`` (a test's or
       scoreboard's check) or ``SimTimeoutError`` (the watchdog's limit in
       simulated time, or a test's own bounded wait). The results file is
       written only when the suite ends, so while it runs the runner reads
       the same from the log: a ``cocotb.regression`` line that reports a
       test failed, and the exception line below it (the last of its
       traceback, or the only line of a time-out). The runner stops the
       suite at the first such test.
     - pass
   * - Survived
     - Every test passed, the log holds no run-time error and the results
       check reports no simulator exit status
     - pass only with a waiver
   * - Not killed by a check
     - A test that failed with any other ``type`` (``AttributeError`` on a
       missing handle, ``SimFailure`` when the simulation ended early, and
       so on) or with no type, a run-time error from a file outside
       ``rtl/checkers/``, a nonzero simulator exit (the line
       ``simulator exited N`` of the results check) with no failed check,
       a results file that is missing, unreadable or empty, or the
       wall-clock limit of 900 seconds
     - fail
   * - No build
     - No results file, and the log holds elaboration or compile errors
     - fail, and the row leaves the table
   * - Line gone, off its line
     - The table's line does not hold the row's old text
     - fail before any run. A row whose line is gone leaves the table, and
       a row whose text moved is moved to its new line.

A test listed in ``dv/known_failures.txt`` fails without the fault as well,
so its failure counts neither way. The log's error lines are read by
``tools/sim_log.py``, which gives each one's source file and line.

History of the table
^^^^^^^^^^^^^^^^^^^^

The area rework removed or rewrote the lines of rows 2, 7, 10, 11, 12, 14,
17, 22, 23, 24, 25, 26, 30, 33, 35, 37, 38, 41, 44, 45 and 49, which
therefore left the table. Rows 46 to 53 were drawn for the units that lost
rows in the first rework, and row 54 for the averaging unit after row 49
went, so the table keeps 30 live rows, 15 on control lines. Rows that only
moved carry their current line. Row 52 survived and row 54 survived, and
both are waived as equivalent with their reasons (row 54 narrows a width
cast that is still wider than its value). The second area rework removed
the line of row 3, which left the table, and row 55 was drawn in the time
base in its place. The matcher's one-writer rebuild removed the line of row
43, which left the table, and row 56 was drawn in the rebuilt matcher in its
place. Row 34 survived on the rebuilt matcher, because no test held events
on both MAC ports at once, and ``test_mac_ports_alternate`` now kills it.
The counter file removed the lines of rows 55 (a time-base counter) and 56
(a matcher counter), which left the table. Rows 57 and 58 were drawn in
their place, in the host's counter file and in the matcher's stage 2.

Row 57 set the counter file's ``MACRO`` parameter to zero, which builds the
file from flops instead of a register-file macro. That is a build choice
and not a fault, and the file forwards every read that meets a write, so the
change is equivalent at the ports. The runner of that time counted the row
killed because four ``host_full`` tests stop with ``AttributeError`` on
the macro's hierarchy, which the flops do not have. Row 57 left the table
because it is a build choice and not a fault, which is a reason beyond the
two that the rule for leaving gives. Row 59 was drawn in its place as a data fault of the
counter file, from the lines of its walk, its take of a pending count, its
read forwarding and the saturation of the matcher's rows (lines 171 to 192,
197 to 210, 224 to 231, 243 to 245, 254 to 259 and 307 to 319, which leave
out the reset values)::

   python3 scripts/mutants.py draw host host_full rtl/host/swr_host_counters.sv \
     --kind data --count 1 --lines 171-192,197-210,224-231,243-245,254-259,307-319

Row 59 writes a row back only when it has nothing pending, while the
pending count is still taken, so every count is lost. The table again holds
30 live rows, 15 on control lines.

The matcher's rework, which split its issue and open passes into modules of
their own, removed the line of row 18, which left the table, and moved the
lines of rows 19, 34 (now in ``swr_matcher_issue.sv``) and 58. Row 60 was
drawn in place of row 18 as a control row of the reworked matcher, so the
table keeps 30 live rows, 15 on control lines::

   python3 scripts/mutants.py draw matcher matcher_unit \
     $(sed 's|^|rtl/matcher/|' rtl/matcher/matcher.f) --kind control --count 1

Row 58 survived its first run (``.ci/run`` on commit 7106105). It cleared
the closed flag that an abort set on the burst of its request slot, which
the abort's last pass sets again, with the aborted flag, before any other
command can read it. That intermediate write was redundant, so it was
removed from the RTL, and row 58 left the table because its line is gone.
The counter file's first pass after reset rewrote the line of row 59, which
left the table too. Rows 61 and 62 were drawn in their place as data rows,
in the counter file's walk, take, saturation and forwarding lines and in
the matcher::

   python3 scripts/mutants.py draw host host_full rtl/host/swr_host_counters.sv \
     --kind data --count 1 --lines 175-182,194-197,213-214,227,233-235,239-241,255-263,311-313,317-323
   python3 scripts/mutants.py draw matcher matcher_unit \
     $(sed 's|^|rtl/matcher/|' rtl/matcher/matcher.f) --kind data --count 1

The table keeps 30 live rows, 15 on control lines, and rows 52 and 54 are
the two waivers.

Runs
^^^^

The last full run (``make mutants`` in ``.ci/run`` on commit 3c9c567) used
the runner that counts only failed checks. It killed 28 rows by a check,
and rows 52 and 54 survived and are waived, with every row on its line. The
run before it (commit 6b3dc0a) used the earlier runner, which counted any
failed test as a kill. Every live row of that time and
row 57 were run with it one at a time (``make mutant-N``, two at once, on
commits 4f05ba8 to 5fd4343, between which only the runner's early stop
changed). All 30 live rows pass.

.. list-table::
   :header-rows: 1

   * - Outcome
     - Rows
   * - Killed by a checker's assertion
     - 13, 15, 16, 21, 36, 40
   * - Killed by a test's ``AssertionError``
     - 1, 4, 5, 6, 19, 27, 28, 29, 34, 39, 42, 46, 47, 48, 50, 51, 53,
       60, 61, 62
   * - Killed by a ``SimTimeoutError`` alone
     - 31, 32
   * - Survived, waived
     - 52, 54

The table gives the run on commit 3c9c567. In the runs one row at a time
before it (commits 4f05ba8 to 5fd4343), row 57 was not killed by a check
(``test_integrity_counters``, ``test_counter_read_in_sweep``,
``test_counter_drop_cause`` and ``test_counter_match_saturation`` stopped
with ``AttributeError``), rows 18 and 59 were killed by a test, and row 58
survived.

After the matcher's rework was merged (commit 89d428c), rows 19, 34 and 60
were run on it and killed by a test's ``AssertionError``, and row 58
survived. Rows 61 and 62 were run on commit ae5ae0d and killed by a test's
``AssertionError`` (``test_reset_values`` and ``test_abort_in_flight``).
The whole table runs in ``.ci/run`` (see Continuous integration).

Continuous integration
----------------------

``.ci/run`` installs the Python packages, checks that the tools are on the
path and then runs every check in one make schedule::

   make -k -j$(nproc) --output-sync=target ci-jobs
   make ci-report

The schedule (``mk/ci.mk``) holds lint, the elaboration check, the model
self-tests, every unit suite, the shards of the three top-level suites, the
formal target, the coverage of every testbench and one job for each row of
the mutant table. The jobs are listed longest first, so the longest test
starts at once, and formal, coverage and mutants share the machine with the
tests instead of waiting for them. The coverage of a sharded suite is one
job, which builds the suite's Verilator model and then runs its shards,
because make would start a job that waits on another only after the rest of
the list. The shards, the proof engines and the C++ builds of the Verilator
models take their extra processes from the jobserver of make, so no more than
``nproc`` jobs run at once. Each job's output is kept in
``build/ci/<job>.log`` and printed whole when the job ends, with its exit
status and time. A failed job does not stop the others. ``make ci-report``
then reads every results file, merges and reports the coverage, reads the
outcome of every mutant and lists the jobs by time. CI fails if any job or
report fails, or if a job of the schedule left no time.

``top_full``, ``top_lite`` and ``top_perf`` run in 6, 4 and 2 shards, on the
simulator and on Verilator alike. Each shard is a process of its own with its
own results folder (``build/test/top_full/shard0`` and so on). Every shard
collects the whole suite and deals it by the test times in
``dv/test_times.txt``, longest first, each test to the shard with the least
time so far. A test that is not in the file counts as the median, so a new
test lands in a shard without editing a list. Each shard writes the whole
deal to ``collected.txt`` beside its results. The results check fails a suite
when the results or the deal of any shard are missing or unreadable, when
the shards dealt differently, or when a test did not run exactly once in its
own shard. Every test seeds its own generators from ``SEED``, so it gets the
same stimulus in a shard as in the whole suite. ``make test-top_full`` still
runs the whole suite in one process, and ``make -j$(nproc) test`` runs the
shards. ``python3 dv/shard.py RESULTS...`` rewrites the test times from
results files, which changes only the balance of the shards.

CI aims at half an hour. A clean run of ``.ci/run`` on commit 3c9c567, in
a fresh clone with an empty ``HOME``, passed in 1,372 seconds on 8 cores,
beside the layout and gate-level runs of release 1.2 (1-minute load
average 11.6 on average and 14.3 at most, sampled every 20 seconds). It ran
471 tests with the one listed failure, the 13 formal tasks (two of them
listed failures), coverage and the 30 mutants. A run on an idle machine
was not made. The run on commit 6b3dc0a took 1,721 seconds at a load of
7.7 with 438 tests, and the run of release 1.1 on commit 6fa99bf 1,561
seconds with 394 tests. The formal job is the longest. The longest jobs of
the run on commit 6b3dc0a were these (the run on 3c9c567 gave formal 1,364
s, the coverage of top_full 969 s, of top_lite 783 s and of top_perf 534
s, test-top_perf-0 626 s, the top_full shards 255 to 423 s and the top_lite
shards 226 to 314 s).

.. list-table::
   :header-rows: 1

   * - Job
     - Time
     - What it holds
   * - ``formal``
     - 1,713 s
     - 13 tasks, which take job slots as the others free them
   * - ``coverage-shards-top_full``
     - 1,174 s
     - the Verilator model, then 6 shards
   * - ``coverage-shards-top_lite``
     - 870 s
     - the Verilator model, then 4 shards
   * - ``coverage-shards-top_perf``
     - 706 s
     - the Verilator model, then 2 shards
   * - ``test-top_perf-0``
     - 690 s
     - the throughput test alone
   * - ``test-top_full-0`` to ``-5``
     - 285 to 411 s
     -
   * - ``test-top_lite-0`` to ``-3``
     - 219 to 346 s
     -
   * - 30 mutants
     - 3 to 110 s each
     -

Runs of release 1.1
-------------------

Release 1.1 was signed off on the RTL of commit 0f1a43a. The later commits
change tests, scripts, make includes and documents, and no file under
``rtl/``. The table lists every check of this guide with the commit it ran
on and its result, and the sections above give the settings and figures.

.. list-table::
   :header-rows: 1

   * - Check
     - Make target
     - Commit
     - Result
   * - Lint, elaboration, every test, formal, coverage and mutants
     - ``.ci/run``
     - 6fa99bf
     - passed in 1,561 s, see `Continuous integration`_
   * - Formal proofs, default tasks
     - ``make formal``
     - 10f3a68, again on dc3d4a5
     - passed, 13 tasks (also in CI)
   * - Synthesis of both builds
     - ``make synth``
     - 0f1a43a, again on dec7997
     - both builds meet the clock. AP-full misses the cell target
   * - Layout of both builds whole
     - ``make pnr``
     - dec7997
     - met at WC and BC, no DRC violation, no unrouted net
   * - Layout of every unit of both builds alone
     - ``make pnr-units``
     - dec7997, 30a4cfc
     - routed with no DRC violation and setup and hold met at WC and BC.
       The CIR power unit's layout failed its slew check, which a later
       repair step mends (see "Synthesis and layout")
   * - Equivalence of each unit's synthesized and routed netlists, and of
       the top's own logic
     - ``make equiv-NAME``, ``make equiv-top-BUILD``
     - dec7997, 30a4cfc
     - proved, except the ingest in both builds (listed)
   * - Wrappers of the unit layouts against the build's ports
     - ``make wrap-check``
     - dec7997
     - passed
   * - Gate level, routed and synthesized netlists of both builds
     - ``make gate-routed``, ``make gate``
     - dec7997
     - passed
   * - The 60 target channels through both tops
     - ``make accuracy``
     - dec7997
     - met on the set of that release, no invalid and no flagged result
   * - Latency, throughput and backlog at line rate
     - ``make test-top_perf``
     - dec7997
     - passed (also in CI)
   * - Murphi protocol models
     - ``make model``
     - dec7997
     - no error in the three models (``exchange`` 3,665,487 states,
       ``matcher_lanes`` 3,852,252, ``matcher_pipe`` 12,166,027)

Not run on release 1.1: whole-build equivalence proofs, which ran out of
their budgets on earlier RTL (listed), the formal tasks that run only with
``FORMAL_ALL=1`` other than those given under "Formal proofs", and the
gate-level exchange on any seed but 2.

Runs of release 1.2
-------------------

Release 1.2 was signed off on the RTL of commit d6e61ff. Commit 3c9c567
changes only the formal runner, its list of known tasks and documents, and
the later commits change documents. The matcher's unit layouts ran on commit
f96cec6 and the units marked ce36369 on that commit, whose RTL for those
units is that of d6e61ff (only the matcher, the host, the core and the
register package changed after it).

.. list-table::
   :header-rows: 1

   * - Check
     - Make target
     - Commit
     - Result
   * - Lint, elaboration, every test, formal, coverage and mutants
     - ``.ci/run``
     - 3c9c567
     - passed in 1,372 s at a mean load of 11.6, beside layout and
       gate-level runs: 471 tests and the one listed failure, coverage
       96.0% of lines, 96.4% of branches and 41 of 41 cover points, 28
       mutants killed by a check and rows 52 and 54 waived, formal as below
   * - Formal proofs, default tasks
     - ``make formal`` (in CI)
     - 3c9c567
     - 11 of 13 tasks pass. ``cover2`` and ``deepcover2`` fail on the pass
       pipeline and are listed (see Formal proofs)
   * - Synthesis of both builds
     - ``make synth``
     - d6e61ff
     - AP-full 81,576 cells (target missed), 367,168 macro bits, +27.5 ps.
       AP-lite 65,461 cells, +114.4 ps. No failing endpoint
   * - Layout of both builds whole
     - ``make pnr``
     - d6e61ff
     - met. AP-full WC +84.8 / +17.5 ps and BC +508.2 / +11.4 ps (setup /
       hold), 0 of 109,642 nets unrouted. AP-lite WC +100.0 / +41.2 ps and
       BC +512.9 / +12.9 ps, 0 of 84,039 nets unrouted. No DRC or antenna
       violation, no instance off the power grid
   * - Layout of every unit of both builds alone
     - ``make pnr-NAME``
     - d6e61ff (host, scheduler, divider, detector, CIR power, refinement,
       the ingest's walk, coefficients and multiplier), f96cec6 (matcher),
       ce36369 (IFFT, time base, averaging, the ingest's admission and
       output, the whole ingest)
     - every layout clean: no DRC violation, no unrouted net, no slew or
       capacitance violation, setup and hold met at WC and BC. The CIR power
       unit and the ingest's output, which failed their slew checks before,
       pass with the repair step after global routing
   * - Equivalence of each unit's synthesized and routed netlists
     - ``make equiv-NAME``
     - as the layouts
     - proved (exit 0) for every unit of both builds, the ingest by its five
       parts. The host's proofs ran out of 900 s on commit ce36369, because
       its pending-count select read two rows past its 30, and pass in 5 to
       34 s since the select spans all 32
   * - Equivalence of the top's own logic, units as black boxes
     - ``make equiv-top-BUILD``, ``make equiv-top-swr_ingest_BUILD``
     - d6e61ff (builds), ce36369 (ingest)
     - proved (exit 0), synthesized netlists
   * - Wrappers of the unit layouts against the build's ports
     - ``make wrap-check``
     - b606978 (RTL of d6e61ff)
     - passed, 0 mismatches in 50 comparisons
   * - Gate level, synthesized netlists of both builds
     - ``make gate``
     - d6e61ff
     - passed: the reset check from x, and the responder exchange from a
       random two-state start (seed 2), which matched the model
   * - Gate level, routed netlists of both builds
     - ``make gate-routed``
     - d6e61ff
     - passed: the reset check from x, and the responder exchange from a
       random two-state start (seed 2), 3 records matched the model with 1
       completed measurement
   * - The 60 target channels through both tops
     - ``make accuracy``
     - 4a7f0cd
     - met on the set of that commit, whose echo powers lay -12 to +6 dB
       about the direct path, with no invalid and no flagged result. The
       measurement path's RTL is unchanged since. Not run again on d6e61ff,
       and not run on the set of the whole class
   * - Latency, throughput and backlog at line rate
     - ``make test-top_perf`` (in CI)
     - 3c9c567
     - passed, the same figures as release 1.1
   * - Murphi protocol models
     - ``make model``
     - 8196c46
     - no error in the two models (``exchange`` 3,665,487 states,
       ``matcher_pipe`` 22,001,009)

Not run on release 1.2: whole-build equivalence proofs, which ran out of
their budgets on earlier RTL (listed), the formal tasks that run only with
``FORMAL_ALL=1``, and the gate-level exchange on any seed but 2.

Runs of the fixes since release 1.2
-----------------------------------

The fixes listed in the README's Release section change the scheduler, the
matcher, the host interface, the detector and the refinement. The last of
them, the reset value of ``DET_MIN_SNR``, changes a constant of the
register package that only the host's register file uses. The sign-off below is on commit 7fd9ea3. Its
detector and CIR power unit have the RTL of commit 7d7bb31, its scheduler,
matcher and refinement that of commit a5a3464, and its other units but the
host that of release 1.2. The layout repairs setup with 50 ps to spare
(``syn/config.mk``), because an AP-full layout without that margin (commit
e19b648) met setup by 10 ps on global-route parasitics and missed it by
45.2 ps at WC after detailed routing, on a PHY port path behind its hold
buffers.

.. list-table::
   :header-rows: 1

   * - Check
     - Make target
     - Commit
     - Result
   * - Synthesis of both builds
     - ``make synth``
     - 7fd9ea3
     - AP-full 81,175 cells (target missed), 367,168 macro bits, +45.4 ps.
       AP-lite 65,917 cells, +35.3 ps. No failing endpoint
   * - Layout of both builds whole
     - ``make pnr``
     - 7fd9ea3
     - met. AP-full WC +164.7 / +37.1 ps and BC +564.1 / +7.8 ps (setup /
       hold), 0 of 107,304 nets unrouted. AP-lite WC +215.7 / +34.2 ps and
       BC +575.3 / +12.0 ps, 0 of 86,517 nets unrouted. No DRC or antenna
       violation, no instance off the power grid
   * - Layout of the changed units alone
     - ``make pnr-NAME``
     - 7fd9ea3 (host, both builds), 7d7bb31 (detector and CIR power unit,
       whose layouts serve both builds), a5a3464 (scheduler and matcher,
       both builds), e754d11 (refinement, whose RTL is that of a5a3464)
     - every layout clean: no DRC violation, no unrouted net, setup and hold
       met at WC and BC. Host AP-full WC +191.7 / +44.5 ps, BC +635.5 /
       +19.3 ps, 0 of 10,363 nets unrouted; host AP-lite WC +255.4 / +52.6
       ps, BC +622.2 / +18.3 ps, 0 of 9,366. Detector WC +340.7 / +20.4 ps,
       BC +690.6 / +10.1 ps. CIR power unit WC +658.8 / +53.1 ps, BC
       +1,199.3 / +16.3 ps. The units other than the host, the detector and
       the CIR power unit keep layouts made before the setup margin was
       added
   * - Equivalence of each changed unit's synthesized and routed netlists
     - ``make equiv-NAME``
     - as the layouts
     - proved (exit 0) for the host of both builds on 7fd9ea3, and for the
       detector, the CIR power unit, the refinement, and the scheduler and
       matcher of both builds on their commits
   * - Equivalence of the top's own logic, units as black boxes
     - ``make equiv-top-BUILD``
     - 7fd9ea3
     - proved (exit 0) for both builds, synthesized netlists
   * - Wrappers of the unit layouts against the build's ports
     - ``make wrap-check``
     - 7fd9ea3
     - passed, 0 mismatches in 50 comparisons
   * - Gate level, synthesized netlists of both builds
     - ``make gate``
     - 7fd9ea3
     - passed: the reset check from x, and the responder exchange from a
       random two-state start (seed 2), 3 records matched the model with 1
       completed measurement
   * - Gate level, routed netlists of both builds
     - ``make gate-routed``
     - 7fd9ea3
     - passed: the reset check from x, and the responder exchange from a
       random two-state start (seed 2), 3 records matched the model with 1
       completed measurement
   * - Noise alone at the reset detector registers, in the model
     - ``make test-model`` (``test_noise_over_one_lsb_is_never_credible``,
       figures printed with ``python3 -m pytest -s``)
     - 17c135a
     - no credible measurement. 45,272 chains lay over floors of one LSB or
       more (23,998 at 1024 points, 21,274 at 2048), 28 of them crossed the
       noise threshold, and the largest ``snr`` was 35 (33 at 1024 points).
       The reset ``min_snr`` lies 13 units (4.9 dB) over the largest seen.
       With the package's reset ``min_snr`` set back
       to 27 the same sweep gave 8 credible measurements at 1024 points and
       20 at 2048
   * - Lint, elaboration, every test, formal, coverage and mutants
     - ``.ci/run``
     - affac6e
     - passed in 1,284 s at a mean load of 8.0: 584 tests and the 5 listed
       failures, coverage 96.1% of lines, 96.5%
       of branches and 41 of 41 cover points, 28 mutants killed by a check
       and rows 52 and 54 waived, formal 11 of 13 tasks with ``cover2`` and
       ``deepcover2`` failing as listed
   * - The 60 target channels through both tops
     - ``make accuracy``
     - 7fd9ea3
     - missed, with the figures of the model: AP-full 13.035 ns RMS and
       0.363 ns at the 95th percentile, AP-lite 13.029 and 0.251 ns, no
       invalid result, the pre-path cause on seed 1058 in the model and in
       the counters, and every record equal to the model (see Test suites).
       The run programs a ``min_snr`` of 40
   * - The 60 target channels in the model at the reset ``min_snr``
     - ``python3 -m swrmodel.accuracy --min-snr 48``, with ``--chains 2``
       for AP-lite
     - 17c135a
     - the figures of ``min_snr`` 40: AP-full 13.035 ns RMS and 0.363 ns
       at the 95th percentile, AP-lite 13.029 and 0.251 ns, no invalid
       result. The AP-full output is the same line for line at 40 and 48

Not run on these fixes: the whole-build equivalence proofs, the unit
layouts of the units whose RTL did not change, the formal tasks that run
only with ``FORMAL_ALL=1``, and ``make model``'s exchange model. No ECO was
made: both builds were laid out anew, and no ECO script or patch exists.

Known issues
------------

Each line is a failing test, a missed target, or a feature not yet built,
with its reason. Failing tests stay in the suite and are listed in
``dv/known_failures.txt`` so that CI reports them without failing.

.. list-table::
   :header-rows: 1

   * - Issue
     - Reason
   * - AP-full has 80,817 standard cells against a target of under 80,000
       (``make synth`` on commit f96cec6, clock gating on). Release 1.1
       (commit 0f1a43a) had 87,149. The RTL of commit 7fd9ea3, with the
       fixes since release 1.2, gives 81,175
     - Every move of the third area plan is built: the counter file, the
       IFFT's short lines in flops, and the matcher's slot store with its
       pass pipeline. The cell total was measured on the whole structure
       and then cut in a second attempt, and it is still missed. The first
       measurement with the slot words in the store gave 81,541 cells
       (commit 9c29827). The second attempt took the matcher's floor and
       acceptance queues out (floor answers and acceptances placed by a
       running count), gated the data module's write registers, and moved
       the counter file's reset sweep into its first service pass with
       narrower pending counts. That gave 80,817, with AP-lite at 65,456.
       Per unit, against the area plan's allocation: IFFT 26,782 (27,100),
       matcher 11,593 (8,500), ingest 9,857 (10,400), refinement 6,748
       (6,800), host 5,351 (4,300), averaging 4,797 (5,100), time base
       4,586 (4,500), scheduler 3,288 (3,250), CIR power 3,043 (3,100),
       detector 2,895 (2,950), divider 734 (750), top 1,143 (1,150).
       Register bits are 12,803 and macro bits 367,168, so no further
       32x46 file fits. The matcher and the host hold the excess. The
       matcher's largest items are the claim tags in flops (the held RX
       tag alone is about 384 cells), which the join ports read in the
       cycle stage 2 may write them, and about 500 flops whose enables
       come too late or whose banks are too narrow for a clock gate
   * - The time base has 4,586 standard cells in AP-full (4,595 in AP-lite)
       against its allocation of 4,500 (``make synth`` on commit f96cec6,
       whose time base is that of 0a4625d, where it had 4,632). Release 1.1
       had 5,191 (commit 0f1a43a).
     - The CFO values moved from flops into a 32x46 register file of their
       own with a written flag per entry (1,472 macro bits, 5.4 kbit in the
       unit), the timing event's fields are held in one stage for both of
       their register file writes, the arrival time's steps share one adder,
       and the counter keeps its whole step once. This took 1,225 cells and
       450 register bits off the first pass, and sending the five outcome
       counts to the host's counter file as events took about 590 more.
       Of the rest, the 48-bit counter with its
       fraction and step about 710, the answer register about 420, and the
       per-entry state about 1,000, because the lookup, result, join, mark,
       CFO, parameter and fetch ports each select the entry they address.
       An answer's due bit formed from the entry's state without its own
       flop cost 64 cells more than the 16 flops it saved, and an enable on
       the outcome counters got no clock gate from synthesis and saved
       nothing, so neither was kept.
   * - The matcher has 11,593 standard cells and 2,174 register bits in
       AP-full against an allocation of 8,500, and 8,737 cells and 1,761
       register bits in AP-lite (``make synth`` on commit f96cec6).
       Release 1.1 (commit 0f1a43a) had 16,192 cells and 3,351 bits in
       AP-full
     - The slot words with their stamps and the burst table sit in the
       slot store's rows, and only the pipeline reads them. With the
       modules kept apart (commit 9c29827, before the second attempt), the
       slot flags, claim tags and epochs took 4,665 cells and 944 bits,
       the emitter 2,962 and 542, stage 2 1,366, the pipeline registers
       795 and 220, the store's ports 710 and 249, and the data port 637
       and 178. The second attempt took the emitter's three queues out
       (80 bits of per-slot numbers in their place) and gated the data
       port's write registers. Tried and not kept: slot flags written as
       one bank a slot (the same netlist), the epoch loaded on every answer
       (matcher 11,463 but AP-full 80,900), and the pipeline's command
       register loaded whenever no pass is in flight (AP-full 80,963, setup
       +23.3 ps). The claim tags and epochs stay in flops as the interface
       specification states, and the staged record words stay, because the
       record port presents all 256 bits at once
   * - The ingest is proved by its parts, not whole, and no netlist of a
       whole build has been proved (``make equiv-swr_ingest_full``, ``make
       equiv-swr_ingest_lite``, ``make equiv-synth-NAME``, ``make
       equiv-NAME``)
     - The four whole proofs of the ingest (commit 30a4cfc) ran out of
       900 s and of 3,600 s each (exit 2). For release 1.2 its five parts,
       synthesized and routed, and its own logic, synthesized, were proved
       on the RTL of commit ce36369, which is the ingest of release 1.2 (see
       Runs of release 1.2). The coefficient part is proved with the RTL's
       x as don't-care, because its sine table leaves the entries past 128
       open. Every other unit of both builds and the top's own logic were
       proved. No whole build was proved on the RTL of release 1.1 or 1.2.
       On earlier RTL, the routed netlists without the reset named ran out
       of 2,400 s (AP-full) and 2,100 s (AP-lite) on the layouts of commit
       79bbff7, and with the reset named the synthesized netlists of commit
       b542d68 ran out of 1,200 s each, as did AP-lite's with
       ``EQUIV_UNSET_REGISTERS=chosen_after_reset``.
   * - The gate-level exchange runs from a random two-state start and on one
       seed, which completes one measurement of three (``make gate``,
       ``make gate-routed``)
     - From an unknown start the unreset datapath registers make control
       unknown in the netlist where the RTL picks a branch, so only the reset
       check runs in four states. One seed takes 20 to 26 minutes per build
       and netlist on a loaded machine. Seed 2 gave three completed
       measurements on the RTL of commit b542d68 and gives one, with two
       invalid, on the RTL of releases 1.1 and 1.2, in the RTL and the model
       alike, so the exchange checks one arrival time per build.
   * - The scheduler uses 69 kbit of macros against 64 kbit planned
     - The session rows fill one 256x256 macro (64 kbit), and the wheel
       slots take four 64x20 macros (5 kbit) of their own. Keeping a slot in
       the spare bits of a session row would need a read before every slot
       write, because the macro has no write mask, and a longer list change.
   * - The formal proofs of the scheduler run at 2 sessions and 2 wheel
       slots and at 4 sessions and 8 wheel slots only (``make formal``)
     - The lemmas read the tables through the RAM wrapper's flop branch, so
       the build sizes (register files and macros) cannot be proved with
       this harness. Both sizes are proved with and without the initiator
       role. The dispatch bound holds for at most 32 exchanges per burst,
       the specified range. The harness assumes that the window is never
       written with more. The scheduler now refuses to start a session
       outside that range, which makes the assumption redundant for running
       sessions, but the proofs were not run again without it. The same
       rules run as concurrent assertions in every simulation, in both roles
       and at the build sizes.
   * - The formal check that the matcher ends every exchange with exactly
       one record credited to its own session is bounded to depth 32, which
       on the slot store's pass pipeline no longer holds an exchange of
       each session, and covers responder exchanges only (``make formal``)
     - It is checked to depth 32 at 2 sessions and 2 slots in both builds
       and passes. Before the slot store held the slot words, depth 32 held
       the shortest trace with a second exchange of each session (both
       second records by step 31). On the pass pipeline the first record
       comes at step 16 and an aborted record at step 28, and ``cover2``
       does not reach a record of each session by step 29, nor
       ``deepcover2`` a second record of each by step 40, so both cover
       tasks fail and are listed in ``formal/known_failures.txt``. A depth
       that holds a second exchange of each session was not found, and a
       bounded check to it was not run. At 4 slots it ran to depth 32
       outside CI on earlier RTL (``deepbmc4``), and 3 slots were not run.
       The unbounded proof (``prove2``) gave no verdict on the three record
       obligations in 1,500 s. It needs lemmas that tie the harness's counts
       to the open queue, the pipeline and the slot flags, and none are
       written. Initiator exchanges are left out because they are opened
       by peer frames, which the ports do not count as opens, so only the
       checker's weaker rule (a burst was opened) covers their records. To
       check them, the harness needs its own model of which peer frames
       open an exchange, stand-ins for the close and for the averaging
       unit's floor answers, and a depth that holds a burst request and a
       whole initiator exchange. No such harness is written.
   * - With a search window as long as the CIR (64 samples at 64 points, as
       the top-level exchange tests configure it), the window starts just
       after the peak, so the crossing can fall on the peak's own trailing
       edge
     - ``top_full_wrapped_first_path`` gives credible results there, but
       never a wrapped one. Configure a window shorter than the CIR. The
       ``wrapped_first_path_accuracy`` tests use a shorter window and give
       credible wrapped results on both tops.
   * - ``top_full_faded_direct_path`` fails: with the direct path 30 dB down
       on the strongest chain and clear on the weaker ones, the result is
       invalid (``fit_reject``)
     - The design matches the model, so the specified algorithm misses.
       The fit runs on the best-energy chain only, where the extraction
       stops before a path 30 dB down, so the first credible path is the
       echo. It lies more than ``fit_tol`` from the detector's crossing,
       which came from a clear chain, and the fit is rejected.
   * - The ingest's backlog head can drop its valid for two cycles without
       being popped, when three beats build up while it is empty
     - The walk behind it does not rely on the head holding, so no beat is
       lost or repeated, but the handshake between the two is not a plain
       valid/ready one. The backlog is the held-head form of
       ``swr_fifo_ram``, for which the FIFO checker asserts only that a
       shown head keeps its data, and the host's buffered form keeps the
       full check.
   * - The host has 5,351 standard cells in AP-full against its allocation
       of 4,300 (5,667 at release 1.1; ``make synth`` on commit f96cec6)
     - Every statistics counter sits in one 32x46 register file, fed by
       event pulses, with one adder. The counter file's first service pass
       after reset clears the file, so its pending counts cover 45 cycles
       and hold 2 to 7 bits, and a sum is written in its add cycle. This
       took about 220 cells off. The pending counts cost about 5 cells a
       bit. The registers take about 2,200 cells for some 770 flops that
       the register map needs, the ring writer about 820, the record merge
       about 570, the table about 400 and the AXI and window logic about
       650. Tried and not kept (counter file alone): one subtraction for
       the drop decision, inverted storage, pending counts as shift
       registers, one-hot selection of the taken count, each within about
       100 cells of the kept form or larger
   * - ``MATCH_UNMATCHED`` and ``AVG_ORPHANS`` are not stepped by any
       top-level test, and ``DROP_SIZE`` cannot be reached in AP-full
     - ``MATCH_UNMATCHED`` needs a cancel that races an answer fetch, which
       the ports cannot place reliably, and no correct stimulus at the ports
       sends the averaging unit a transfer for an unknown burst. Both are
       stepped in the matcher, averaging and host unit tests, and every
       top-level counter check requires them to stay zero. The exact count
       of ``INGEST_MARK_LOST`` in ``top_*_counter_events`` is checked only
       for a range, because no model gives it.
   * - The drop cause compares the old counter value with ``DROP_THRESH``
       one cycle before the write
     - A write to ``DROP_THRESH`` in the cycle between a drop counter's read
       and its write decides that one crossing against the old threshold
       for the old value and the new one for the sum.
   * - Synthesis figures move between runs of nearly the same RTL
     - Units whose RTL did not change moved by up to about 300 cells, and
       the worst setup slack by up to about 100 ps, between runs during the
       area rework. The figures in this guide are from one ``make synth``
       run of the RTL of release 1.1 (commit 0f1a43a), where AP-full's
       worst slack is +67.6 ps and AP-lite's +45.2 ps, and a second run on
       the same RTL gave the same figures. In earlier runs the ingest's
       multiplier operand paths and the matcher's stage-2 command to the
       slot flops came closest to failing, and in this one the IFFT's
       rotator input in AP-full and the detector's peak product in
       AP-lite.
       On the RTL of release 1.2 the same tree synthesizes to the same
       figures every time, but changing only the ``VERSION`` constant moved
       AP-full from 80,817 to 81,576 cells, with every unit moving by up to
       about 200 cells, so a move of a few hundred cells in one run is
       within this spread.
   * - The matcher's B1 rule (a flag set wins over a clear in the same
       cycle) is not needed by its current pipeline, so its tests cannot
       tell the rule from its opposite
     - Stage 2 reads a slot two cycles after it takes the check, so it
       already sees the join answer. ``test_answer_meets_eval_clear`` and
       the pipeline model pass with the clear winning as well. The rule is
       kept on every flag of the one-writer pipeline as a safeguard, with
       two stated exceptions: a stage-2 step that restarts a slot's joins
       clears them against an answer in the same cycle. (The sweep's mark,
       a third exception on earlier RTL, went with the slot store.)
   * - The IFFT's stage-2 rotator holds its four constants in the RTL
       instead of taking them from the generated table
     - A change of the table's quantization would be seen only through the
       bit-exact tests (``ifft_core``), which compare against the model.
   * - The ingest's output holds the last sample of a chain while a
       product is still in its last stage (``valid1`` in ``out.valid``),
       a case that the output queue's timing no longer allows
     - The term costs one gate and was left in when the queue moved into a
       register file, because removing it needs the ingest and top-level
       suites run again.
   * - The pre-path check adds up to 9 cycles to the detector's hold of
       the IFFT between chains, which raises the bound from about 135 to
       about 144 cycles
     - The design review computed that a hold of about 145 cycles at 2048
       points and line rate takes the backlog to about 510 of its 512
       entries. ``top_perf_backlog_longest_hold`` puts every chain of four
       measurements, sent 42,500 cycles apart with the chains back to back,
       in the case that reaches the bound. The window's partial first block
       reaches the threshold with no crossing, the crossing is the last
       sample of a block in another super-block, and the check reads 8
       blocks. The crossing sits at the foot of a 16-sample rise in two
       measurements and on the peak in the other two. With the rise the
       power store's input was not ready for 131 cycles per chain and the
       IFFT was held for 118, and with the crossing on the peak for 124 and
       111. The backlog high-water mark was 487 of 512 (473 with the
       crossing on the peak), no measurement was dropped, and every result
       matched the model. Each cycle of hold per chain adds about 2 entries,
       so about 12 more cycles would fill the backlog. By that rate a hold
       at the specified bound of about 144 cycles, 13 or more cycles above
       the hold measured here, would overflow it.
   * - The integrity defaults suit 80 MHz. At 160 MHz the default lead
       span of 24 samples is 150 ns, shorter than the 200 ns over which the
       accuracy channel set places echoes
     - In the model, one channel of the throughput test of ``make
       test-top_perf`` (160 MHz) has a lead of 25 samples and would be
       flagged. That test checks measurements only, so no record shows it.
       Program ``INTEG_LEAD`` for the bandwidth in use; the defaults were
       chosen on the 80 MHz development channels.
   * - The IFFT's two rotators (``swr_ifft_twiddle`` and
       ``swr_ifft_twiddle_const``) repeat the same rounding and clipping
       stage
     - One shared output stage would serve both. It was left as it is
       because the change needs the IFFT and top-level suites and a
       synthesis run again.
   * - While a peer frame waits in the frame register, the RX events of
       every session wait too
     - The frame register holds one frame, and the RX port is not ordered
       by session, so a frame that waits for its lane holds the RX events
       behind it. The wait ends when an exchange of its burst ends and that
       lane's record is accepted, or when its session is aborted, so with
       the ring stopped it lasts until the host lets the ring take records
       again. Exchanges of other sessions can time out meanwhile. TX-done
       events go on, so more than two acknowledgments of one burst can
       overtake their frames, and an exchange whose acknowledgment is pushed
       out ends ``TIMEOUT``. The random initiator unit test met this and now
       sends a peer frame only after the matcher has taken the one before.
       Aborts and closes go on, so no command of the scheduler waits in the
       matcher for a record to be accepted.
   * - The lane rule's tests also pass on the RTL before the frame register
     - ``test_lane_takes_free_secondary``,
       ``test_frame_waits_both_lanes_undelivered``,
       ``top_full_frame_takes_free_lane`` and
       ``top_full_frame_takes_delivered_lane`` pass on both, because the
       earlier RTL already took a free secondary. Only the pipeline model,
       with the rule undone (``LANE_BY_TABLE``), shows the fault. The
       top-level initiator peer waits for each exchange's answers before it
       sends the next frame, so the random top-level tests never reach the
       drop or lane rule, and only the directed tests do.
   * - The slot store's read forwarding assumes that read data is used only
       in the cycle after the read
     - A row written in the cycle before its read comes from the store's
       write register. No assertion checks that the pipeline never uses a
       row's read data later, which would miss a write made in between.
       Found by reading the design.
   * - The pipeline model runs two of its variants on the model before the
       drop and lane rules only
     - ``ACK_FIRST`` true and ``CLOSE_WAITS_FRAME`` with ``FRAME_ORDER``
       false were not run again on the current model. As shipped, the
       model lets an exchange timeout run out only while a frame waits, and
       leaves out the timeout of an exchange without its follow-up, to stay
       under five minutes.
   * - The accuracy target is missed on the channel class, in the model
       with the settings of ``make accuracy``. The target set gives
       13.035 ns RMS and 0.363 ns at the 95th percentile with four chains,
       and 13.029 and 0.251 ns with two. Four further draws of 60 channels
       give 0.332 to 0.441 ns RMS and up to 0.856 ns at the 95th percentile
       with four chains, and up to 0.980 ns RMS and 1.043 ns with two, one
       result invalid. ``make accuracy`` gives the target set's figures on
       both tops, with every record equal to the model (see the accuracy
       runs in Test suites). ``test_target_seeds_meet_the_accuracy_target`` fails for four
       and two chains
     - The model is the specified algorithm, and the RTL equals it on every
       record of ``make accuracy``, so the algorithm misses. On seed
       1058 the direct path lies 6 dB below an echo 8 samples later, which a
       second echo 0.16 sample away adds to in phase, so the direct path
       stays under the detector's peak factor of -9 dB on every chain and
       the result is the echo, 100.9 ns late. On seed 5002 with two chains
       the detector crosses on echoes 3.3 samples after the direct path, and
       the fit finds the direct path but is rejected by ``fit_tol``. Every
       other channel beyond 0.6 ns (14 of 300 with four chains, 12 with two,
       over the five draws) has an echo within 1.7 samples (21 ns) of the
       direct path, and most have four or five echoes. The fit's first new
       path lands on the merged lobe of the pair, and its re-estimation
       rounds leave the pair merged, which puts the first path up to 3 ns
       late, or split with a weak path ahead of the direct path that still
       passes the credible threshold, up to 7 ns early. Channels whose
       nearest echo is more than 2.5 samples away give about 0.05 ns RMS.
       Register settings alone were not found to meet the target. The model
       was run on the target set, seeds 2000 to 2059, 3000 to 3059, 4000 to
       4059 and development seeds 0 to 59 at peak factors of -9 to -18 dB,
       credible thresholds of -10 to -21 dB, ``fit_tol`` of 8 to 40 and
       tapers of 96 to 250 bins (not every combination). A peak factor of
       -10.5 dB, or -12 dB with ``fit_tol`` of 16, recovers seed 1058, but
       the RMS stays at 0.33 to 0.44 ns with four chains. Lower peak factors
       put the crossing on sidelobes, and the fit is then rejected on up to
       41 of 60 channels
   * - Seed 1058 of the target set raises the pre-path cause at the default
       thresholds, so ``test_target_seeds_raise_no_integrity_cause`` fails
       for four and two chains, and ``make accuracy`` fails its integrity
       check on both tops (see the accuracy runs in Test suites)
     - The detector misses the direct path (see the entry above), so the
       check sees the direct path's energy ahead of the reported first path.
       The flag is correct for that result, but the specification's rule
       that no check fires on the 60 accuracy channels does not hold.
   * - Tests other than the accuracy runs take their inputs from a shared
       random stream
     - They draw the peer's TX chain and phase, the order of TX-done and
       response, and their RX offsets from one stream whose use depends on
       the block's timing, so their inputs move when the timing changes.
       The accuracy set's fingerprint test fails if the NumPy random
       streams ever change.
   * - Mutant row 57 left the table as a build choice, a reason beyond the
       two that the requirements allow (does not build, line gone)
     - The row turned the counter file's register file into flops, which is
       equivalent at the ports, and it was counted killed only because four
       ``host_full`` tests stopped on the missing macro hierarchy. Row 59,
       drawn by the script in the counter file's walk, take, saturation and
       forwarding lines, replaces it.
   * - The pipeline model holds the pass timings of an earlier form of the
       table Reads of a pass, not those of the RTL
     - The model reads both burst rows in every pass and acts a cycle after
       its last read, with stage 2 writing the burst rows one and two
       cycles after its act. The RTL's checks read burst row 0 only, its
       retirement, record and outcome passes read only the slot row and act
       a cycle after their issue, and a row written in the cycle before its
       read comes from the store's write register. The model therefore
       checks the order of the passes and their rules, and the cycle timing
       of the RTL is checked by the unit tests only. The model was not
       rewritten to the RTL's timing for lack of time.
   * - A ``TX_CAL`` write waits as long as TX events arrive every two cycles
       in the phase that takes the calibration rows
     - Every host access to the calibration rows reads the row first, and
       a write must be granted in the next cycle, which a TX event's
       calibration read takes. The top-level test sends TX events in runs
       of 12 so that the write goes through. Found by reading the design
       and in a unit testbench.
   * - The bound checkers judge the reset edge when ``rst_n`` rises in the
       same time step as a clock edge
     - ``disable iff (!rst_n)`` reads the current value of ``rst_n``, so
       a reset released on the edge, as a flop-driven reset would be, lets
       the checkers see the unreset state of that edge. From a random
       two-state start about 35 assertions fired there. The power-up test
       releases ``rst_n`` at a falling edge, and the other tests start from
       a reset of eight cycles, whose state is known at its last edge.
