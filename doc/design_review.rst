Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below was shown with a failing case,
and the plan was fixed before the RTL was written. A second reading of the
plan added the cases at the end of the table. The last column names the test
or run that covers the finding. Every test named there is in the CI suite
and passes. The runs outside CI (``make synth``, the layouts
and proofs, ``make model`` and ``make accuracy``) are given with their
commits and results in the verification guide. A review of the area
plan, which cut every unit to a cell, register-bit and macro allocation,
added the next five rows. A review of the second area plan and the
integrity checks added the rows after those, the last two for the
integrity checks. A review of the third area plan (the matcher's slot
store in a register file, the counter file and the IFFT's short delay
lines in flops) added the next five rows. A code review of the tree after
the first pass of that plan added the next four. The rows after those are
faults found in the released design, each shown with its failing case.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - An initiator session waits for "no exchange in flight", but its slot
       stays in flight until the peer's report, which normally comes inside
       the next exchange. No exchange after the first is sent, and no RTT is
       produced.
     - high
     - The matcher gives the scheduler the local outcome as soon as the local
       stamps are joined. The exchange then waits for its report in a
       report-awaiting slot found by follow-up token, and a report timeout
       ends it with a "no report" record.
     - ``matcher_*`` initiator burst with every report one exchange late,
       the last report after the burst, one report missing
   * - A short measurement finishes before the MAC's RX event, a ToD exists
       long before TX-done, and a drop notice comes at the first beat. A map
       written only by MAC events has nowhere to keep them, and after a tag
       wrap a stale entry can credit another session.
     - high
     - A 16-entry frame table in the time base, allocated by the PHY timing
       event and checked against the full tag. The join completes on
       whichever side arrives second.
     - ``timebase_*`` joins in either order, reuse after 16 frames and after
       a tag wrap; ``matcher_*`` MAC events before and after the ToA
   * - Nine initiator sessions due in one tick take all eight averaging
       slots. The ninth blocks the dispatch queue, the eight holders queue
       behind it, and no burst can end.
     - high
     - A session enters the dispatch queue only when its own conditions
       hold, otherwise it returns to the wheel for the next tick. The queue
       head waits only for global credits.
     - ``sched_*`` nine and sixteen initiator sessions started together;
       formal dispatch bound
   * - The host aborts, deletes and re-creates a session that already sits
       in the dispatch queue. The old entry still issues a request and the
       new session issues another.
     - medium
     - A queued bit and a generation count per session. Abort and delete
       bump the generation, and a stale entry is dropped at the queue head.
     - ``sched_*`` abort, delete and re-create while queued and in flight;
       formal proof of no double issue
   * - A ring write response held across the block's reset is taken as the
       response to the first record after reset, so the host can read a
       record before its data landed.
     - medium
     - The ring port's interconnect is reset with the block. Clearing the
       ring enable drains the bursts in flight. After reset the ring stays
       disabled until re-armed, and a stray response is ignored and counted.
     - ``host_*`` reset in mid-burst with the memory model reset too, and a
       stray response after reset
   * - A burst configured for 16 exchanges with 4 trimmed per end but only
       7 values stored leaves a negative count for the divider.
     - medium
     - Trim floor(n x fraction) from each end of the n values stored. Fewer
       than two values left gives an invalid summary.
     - ``rtt_*`` bursts of 0, 1, 2, 7, 10 and 32 values at several fractions
   * - Two frame formats share an FFT size but not a tone set, so every
       frame of one format is abandoned on a tone-count mismatch.
     - medium
     - Eight tone maps, each with its own size, base and window. The RX
       timing event names the map.
     - ``ingest_*`` interleaved frames of two maps with the same size
   * - At 80 MHz the resolution is about 12.9 ns while echoes start 10 ns
       after the direct path. An ideal peak estimator gives 4.6 ns RMS and
       17.5 ns at the 95th percentile on the accuracy channel set.
     - high
     - The refinement zooms the best chain to 1/8 sample by replaying its
       tones through the IFFT eight times, then fits a local multipath model
       with a pulse table per tone map, fixed by a model study on
       development seeds.
     - ``make accuracy`` on the 60 target channels
   * - The SRAM estimate left out the frame table and counted odd widths at
       bits instead of macro shapes, giving about 395 kbit.
     - high
     - Frame table in flops, power RAM and record buffers in 512x8 tiles,
       32-bit long delay lines, 12-bit record components, per-session tables
       in 256x32 macros. About 344 kbit.
     - ``make synth`` macro bits per build
   * - Normalizing the IFFT to a 16-bit output by the input-peak bound costs
       one bit on full-scale random input and gives 57 dB SQNR.
     - high
     - An 18-bit normalized output and an 18-bit squarer. About 69 dB is
       expected.
     - ``ifft_*`` SQNR against NumPy at every size
   * - A complex multiply and an add in one loop take about 2.6 ns against
       the 2.35 ns period, so a recursion can only produce one term every
       two cycles.
     - medium
     - Every loop that closes through a multiplier is interleaved over at
       least two independent points. The zoom uses the IFFT.
     - ``make synth`` timing at 425 MHz
   * - Four-multiplier twiddles, separate small products and per-session
       tables in flops came to 72,000 to 83,000 cells.
     - medium
     - Three-multiplier twiddles, one shared sequential multiplier for the
       rare wide products, the refinement on the ingest's multipliers, and
       per-session tables in SRAM.
     - ``make synth`` cells per build and per unit
   * - Two parts range each other, one as initiator and one as responder.
       The responder never stamps the arrival of the initiator's frame or
       the departure of its own reply, so the initiator gets no t2 and t3
       and every exchange ends without a report.
     - high
     - The initiator role follows the responder's frames: a peer ranging
       frame opens the exchange, its arrival is t2, our acknowledgment's
       departure is t3, and t1 and t4 come from the peer's follow-up.
     - ``matcher_*`` and ``top_*`` initiator against responder stamps
   * - The strongest chain is chosen for the zoom, but its direct path can
       be faded while another chain shows it. The fit then reports an echo
       as a valid first path.
     - high
     - A fitted path is accepted only within a programmable distance of the
       detector's combined first path mapped into the best chain's frame.
       Otherwise the result is invalid.
     - ``refine_*`` fit rejected by the tolerance; channels whose path
       powers differ between chains
   * - A channel estimate that stops after two of four chains leaves the
       measurement path busy for good, and every later measurement is
       dropped.
     - high
     - A measurement is abandoned whole when a beat with another tag
       arrives or no beat comes for a programmable gap. The ingest clears
       its backlog and tells the IFFT and the back end to drop it.
     - ``ingest_*`` incomplete measurement by tag change and by gap
   * - With the peer's crystal 20 ppm fast, multiplying the peer's
       turnaround by (1 + delta) doubles the error instead of removing it.
     - medium
     - CFO is defined as received minus local carrier. The correction is
       applied to the interval measured on our own clock, giving
       RTT = (t4 - t1) - (t3 - t2)(1 + delta) in the initiator role.
     - ``rtt_*`` RTT against true distance with both offset signs
   * - A phase trim between t1 and t4 shifts one local stamp and gives a
       wrong RTT that is still marked valid.
     - medium
     - Every stamp carries the time base's trim epoch. An exchange whose
       local stamps come from different epochs ends with a time-step status
       and no RTT.
     - ``timebase_*`` epoch on trim; ``matcher_*`` exchange across a trim
   * - An exchange waiting for its report keeps its frame-table claim.
       When the tag comes round again, the late report releases the new
       frame's entry and its arrival time is lost.
     - medium
     - The matcher copies stamp, epoch, CFO and quality into its slot when
       the join completes, and the frame-table entry is released then.
     - ``matcher_*`` late report after a tag wrap
   * - At about three cells a register bit (flop, inverter and enable
       multiplexer on ASAP7), 15,000 register bits and 45,000 cells of logic
       come to 90,000 cells, above the 80,000-cell target, and the measured
       logic alone was 91,500 cells.
     - high
     - Synthesis gates the clock of register banks that share an enable
       with the library's ICG cell, which brings a bit to about two cells.
       Every unit has a register-bit allocation beside its cell allocation.
       Gating is counted only after a gated unit passed layout at both
       corners and the equivalence check.
     - ``make synth`` cells and register bits per unit; ``make
       pnr-units`` on release 1.1, every unit of both builds gated, with
       setup and hold met at WC and BC; ``make equiv-NAME`` on the gated synthesized and
       routed netlists of every unit but the ingest, whose proofs ran out
       of their budgets (listed in the verification guide)
   * - The IFFT cannot fit 28,000 cells. Its 15 real multipliers, twiddle
       table and adders are about 26,900 cells of logic, and the flops the
       plan keeps (lines of 16 samples and less, one register per
       butterfly, product registers) add about 1,900 bits.
     - medium
     - The allocation is raised to 31,000 cells, 2,600 register bits and
       71 kbit, and other units are cut to keep the total at 77,100. The
       lines of 64, 32 and 16 samples are in register files, the shorter
       lines shift in flops, every stage counts its own positions, and a
       butterfly has one register. A full twiddle product misses the clock,
       so its partial products are registered. The rotator after stage 2
       sees only multiples of 2 pi/16 and is built from constant shift-add
       rows, and the other rotators read one octant table each. The second
       area plan then set the IFFT's allocation to 27,000 cells and 3,000
       register bits.
     - ``make synth`` on commit 0f1a43a: 26,198 cells, 2,943 register bits
       and 68.6 kbit in AP-full with clock gating; ``make test-ifft_core``:
       65.6 dB SQNR at 2048 points to 78.6 dB at 64 points
   * - With the values sorted by insertion in the burst slot's RAM, the
       last report completes a burst's last exchange and the close starts in
       the next cycle while that value is still in the multiplier and the
       insertion. The summary counts three values of four, and the freed
       slot can take the late value for another session.
     - high
     - The close follows the burst's values on the same in-order path,
       behind its last value, so it starts only after that value has been
       inserted. The slot is freed only after its summary record has been
       accepted.
     - ``rtt_unit`` burst whose last report arrives last, with a new burst
       claiming the freed slot at once, against the model; sixteen
       exchanges back to back
   * - With the block maxima in a register file, a search that walks the
       table one entry a cycle from the window start lengthens the stall
       between chains. At 2048 points with the peak in block 63 and the
       crossing in block 60 it takes about 145 cycles, and the backlog
       reaches about 510 of its 512 entries.
     - medium
     - Eight super-block maxima in flops are compared with the threshold
       at once. Then the block maxima of the chosen super-block are read
       from the register file, and the samples of one or two blocks from
       the power RAM. The table is never walked.
     - ``top_perf_backlog_far_crossing`` backlog high-water mark at line
       rate, four chains at 2048 points, crossing 16 blocks before the
       peak and 46 after the window start; ``top_perf_backlog_longest_hold``,
       every chain in the geometry of the detector's longest hold
       (high-water mark 487); ``fpdet_stall_far_crossing``
   * - A TX timing event and the CFO of another frame arrive in the same
       cycle, and the frame table has one write port. One write is lost, and
       the entry keeps the CFO of the frame that used it sixteen frames
       before.
     - high
     - The CFO and the status are in flops. The register file's write port
       serves the PHY's two pending words of the last timing event first,
       and the result's writes yield to them. Timing events are at least two
       cycles apart, and a read waits for a buffered write to its entry, so
       a join is answered only from written words.
     - ``timebase_unit`` event, CFO, result and ToD in one cycle, then
       events at the least spacing (``same_cycle_writes_and_least_spacing``)
   * - A session needs 274 bits (configuration 64, state 63, wheel and
       queue links 42, follow-up token, valid bit and stamps 105). Keeping
       t4 as its 32-bit difference from t1 leaves 258, which does not fit a
       256-bit row, and 72 or 77 kbit of session macros take AP-full to 363
       or 368 kbit.
     - medium
     - Three fields are formed when the row is read instead of stored: t4
       as t1 plus the 32-bit difference (a turnaround of 2^32 ps or more
       keeps no follow-up), the follow-up valid bit as a follow-up token
       other than 0, and ``linked`` from the state and the burst duration.
       The specification lists the 256-bit row. It fills one 256x256 macro,
       and the wheel slots take four 64x20 macros, 69 kbit in all.
     - ``make synth`` macro bits on commit 0f1a43a (scheduler 69.0 kbit,
       AP-full 358.6 kbit);
       ``sched_unit`` and ``sched_lite`` ``test_follow_up_turnaround``
       (turnarounds of 2^32 - 1, 2^32 and more ps, across the 48-bit wrap);
       ``top_*_follow_up_limit`` against the model; the scheduler's formal
       tasks
   * - After reset the host loads tone maps 0 to 3, and an RX event names
       map 5. With the descriptors in a register file, the entry of map 5
       holds whatever the macro held, and the measurement is admitted
       against wrong tone codes.
     - medium
     - The host interface clears every calibration and descriptor entry
       after reset, and a unit read during the clear returns zero. A map
       becomes valid only when the host writes its ``MAP_CTRL`` with the
       valid bit set.
     - ``top_*_unloaded_map_after_reset``: every map valid before a reset,
       maps 0 to 3 loaded after it, map 5 dropped with ``DROP_MAP`` and map
       3 measured; ``top_*_unloaded_map``, which also checks that an
       exchange whose response names map 5 ends invalid; ``host_full``
       ``test_table_clear``
   * - The matcher records slot 3 as the claimant of frame-table entry 5 in
       the cycle that entry 5's ToA is written. Each side sees the other
       absent and waits, and slot 3 times out with t1 and t4 both present.
     - high
     - Each entry keeps a due bit formed from the state it takes at that
       edge (live, claimed, final status). A claim and a result write, or a
       claim and a drop mark, at one edge make the answer due at once, and
       loading the answer releases the entry, so it is sent exactly once and
       names the claiming slot.
     - ``timebase_unit`` ``claim_meets_result``: claims a cycle before, at
       and after the edge of the result write, and with a drop mark, each
       answered exactly once with its slot
       ``matcher_unit`` ``test_claim_meets_result`` and
       ``test_answer_meets_eval_clear``; the pipeline model's check-clear
       case (``make model``); ``top_*_claim_result_sweep``, which moves the
       MAC RX event one cycle at a time across the measurement's completion
   * - 1024 points, direct path at 2.4 samples, a pre-path guard of 4
       samples. The guard reaches into block 63, which holds the path's
       leading edge at indices 1022 and 1023, so a check on block maxima
       sees that edge and flags an ordinary channel.
     - medium
     - Span and guard are rounded outward to whole blocks, and every block
       from the one touching the guard to the first path's own block is
       left out. The guard and its far end are cut to N - 1 samples, so a
       span as long as the CIR cannot wrap onto the guard's block.
     - ``fpdet_path`` ``fpdet_integrity_guard_blocks`` (this case, no
       cause with block 63 above the threshold) and
       ``fpdet_integrity_prepath_wrap`` (wrap at 64 and 2048 points, a span
       as long as the CIR); ``top_*_integrity_prepath`` and
       ``top_*_integrity_prepath_wrap`` against the model; ``make
       accuracy``, where the pre-path cause is raised on one channel only,
       whose first path is an echo
   * - t4 - t1 = 50,000 ps and a corrected turnaround of 50,400 ps. The
       modular RTT is 2^48 - 400, never below the floor, and it sorts to the
       top of the burst.
     - medium
     - The RTT is read as signed (valid for magnitudes under 2^47 ps) and
       compared with the sign-extended floor, sorted and summed as signed.
       A flagged exchange is left out of its burst and counted in the
       summary.
     - ``rtt_unit`` ``test_floor_negative_rtt`` (-400 ps across the wrap,
       flagged by a floor of 0, kept and the signed minimum with a floor of
       -401) and ``test_floor_below``; ``top_full_integrity_rtt_floor``
       against the model
   * - Two aborted slots of one burst retire in consecutive steps. The
       second reads the burst entry in stage 1 while the first writes it in
       stage 2, so the burst's count drops by one instead of two, the burst
       never closes and its averaging slot is never freed. An evaluation
       beside a retirement of the same session leaves a stale session row
       the same way.
     - serious
     - A command that reads or writes slot-store rows enters stage 1 only
       when the pass before it has written its rows, so every read sees the
       last write of its row.
     - ``matcher_unit`` ``test_lanes_retire_back_to_back``,
       ``test_lane_retire_beside_close``, ``test_burst_retire_beside_open``,
       ``test_eval_beside_lane_retire``, ``test_retire_beside_open``,
       ``test_eval_beside_retire``; ``matcher_lite``
       ``test_lite_retire_beside_open`` and ``test_lite_eval_beside_retire``;
       ``top_full_initiator_abort_two_open``; the pipeline model with an
       early issue finds the stale read (``make model``)
   * - Exchange 4 of a session waits for a report that never comes,
       exchange 5 completes locally, and the report for token 5 arrives. A
       command that reads one candidate reads token 4, discards the report
       as out of order, and exchange 5 ends with no report.
     - serious
     - A report reads both report-awaiting candidates of its session and
       acts on the one whose token matches. The sweep's bound on a
       timeout's lateness counts the extra step.
     - ``matcher_unit`` ``test_report_names_newer_candidate``,
       ``test_reports_late_one_missing``, ``test_ack_names_newer_candidate``,
       ``test_timeout_under_flood``; ``top_full_initiator_late_report``
       against the model; the pipeline model reading one candidate
       deadlocks (``make model``)
   * - 36 counter indices in a 32-row file leave four without a row, and a
       second file would take AP-full to exactly 360 kbit.
     - medium
     - The 30 counters that exist take rows 0 to 29 by the row map of the
       interface specification, and no file is added. The matcher's slot
       store takes the other freed file.
     - ``make synth``: AP-full 367,168 macro bits, under the limit of
       368,639 (see the verification guide for the commit)
   * - A stray ring response in the first cycle after reset pulses its
       counter, the service writes 1 to the uncleared row, and the sweep
       then writes zero over it.
     - minor
     - The service's first pass after reset adds each pending count to zero
       instead of to the uncleared row, so it clears the file and keeps
       every event of its first cycles. A read in cycles 0 to 31 answers
       zero.
     - ``host_full`` ``test_counter_read_in_sweep``,
       ``test_counter_reset_mid_count``; ``top_*_counters_across_reset``
       (a stray response taken in the first cycle after reset is counted,
       AP-full)
   * - The IFFT's lines of 8 and 4 samples are 36 and 38 bits wide, so
       moving them into flops takes 440 flops, not 408.
     - minor
     - The plan counts about 950 cells. The lines are rings with one read
       multiplexer, which cost less than lines that shift.
     - ``make synth``: the IFFT grew by 760 cells and 441 register bits in
       AP-full, and ``make test-ifft_core`` keeps its SQNR (78.6 dB at 64
       points to 65.6 dB at 2048) bit for bit
   * - A timeout stamp keeps 8 bits of coarse ticks, and a timeout under
       128 cycles had one-cycle ticks. A peer frame waiting in stage 2 for a
       lane whose record the host held stopped every check, so a slot's age
       could wrap, and even without a stall a check every 256 cycles would
       read the same age each time and never end the slot.
     - serious
     - A frame that waits for its lane waits in a frame register outside
       the pipeline, so every busy slot is checked within 336 cycles. The
       tick is at least four cycles (a shift of at least 2), so a check
       reads an age of at most 214 ticks, below the 256 at which it wraps.
     - ``matcher_unit`` ``test_timeout_wrap_edge_held_records``,
       ``test_timeout_bounds_at_shift_edges``; ``matcher_lite``
       ``test_lite_timeout_wrap_edge_held_records``,
       ``test_lite_timeout_bounds_at_shift_edges``;
       ``top_full_timeout_ring_held`` and
       ``top_full_timeout_ring_held_responder`` (the least timeout with the
       ring's write address channel held for over 5,000 cycles). The
       checker's ``a_check_gap``, ``a_wait_ends`` and ``a_report_ends``
       fail any test in which a slot outlives its bound, as a wrapped age
       would. On the RTL before the fix the first and fifth test fail
   * - A follow-up arrives for an exchange that still waits for its own
       answers, and the next frame finds two exchanges open. Its drop pass
       ended the older exchange ``NO_REPORT`` although its report had come.
       With no exchange open, the rule did not say which lane a frame takes,
       so a frame could wait for the primary's undelivered record while the
       secondary was free.
     - medium
     - An exchange whose follow-up has arrived is never dropped. It ends by
       its joins or its exchange timeout, and the frame waits in the frame
       register until a lane is free. A frame takes a lane that holds no
       open exchange and whose last record is delivered, the primary when
       both qualify.
     - ``matcher_unit`` ``test_drop_keeps_followed_exchange``,
       ``test_frame_waits_followed_exchange_timeout``,
       ``test_ack_taken_while_frame_waits``,
       ``test_lane_takes_free_secondary``,
       ``test_frame_waits_both_lanes_undelivered``;
       ``top_full_followed_exchange_not_dropped``,
       ``top_full_followed_exchange_timeout``,
       ``top_full_frame_takes_free_lane``,
       ``top_full_frame_takes_delivered_lane``; the pipeline model with
       either rule undone finds the fault (``make model``)
   * - Mutant row 57 turned the counter file's register file into flops, a
       build choice that is equivalent at the ports, and it counted as
       killed only because two tests stopped on the missing macro
       hierarchy. No check saw a wrong value. Row 58 was waived by an
       argument that its line was redundant, which made three waivers.
     - medium
     - The mutant runner counts a kill only when a test's own check, a
       checker's assertion or the cycle watchdog fails, and reports any
       other failure as not killed by a check. Row 57 left the table and
       row 59, a functional fault of the counter file, was drawn. The
       redundant line of row 58 was removed from the matcher, so row 58
       left with its line, and rows 61 and 62 were drawn. Rows 52 and 54
       are the two waivers.
     - ``make mutants`` in ``.ci/run``; the runner's classification is
       described under Mutants in the verification guide
   * - The responder peer drew each measurement's coarse index, timing
       offset and phase from one random stream, and how much of it an
       exchange used depended on the block's exchange timing. A timing
       change in the matcher therefore changed the 60 accuracy channels and
       moved ``make accuracy`` for AP-full from 0.218 / 0.303 ns to 0.231 /
       0.384 ns with the RTL equal to the model on every channel.
     - medium
     - Each channel draws its whole realization (paths, noise, coarse index,
       timing offset, phase and CFO) from its own seed, 1000 + n for channel
       n, and the set is built before the run, so the channels are the same
       on every run and every RTL.
     - ``make accuracy`` on both tops; the reference model's
       ``test_target_set_is_the_recorded_one`` and
       ``test_accuracy_set_ignores_draw_order``
   * - AP-full, ring full: the host aborts a queued session whose entry
       waits at the queue head for result space. The scheduler holds every
       action on the head's session, so the abort is never answered and
       every later AXI4-Lite write waits.
     - high
     - An action waits only for a head that has reserved its credits or is
       offered. A pending action on the head's session keeps it from
       reserving, and an abort or delete drops the entry.
     - ``sched_unit`` and ``sched_lite`` ``test_abort_head_waits_for_space``
       and ``test_abort_head_space_race``; ``top_*_abort_at_queue_head``
   * - AP-full, ring stopped: a peer frame waits for its lane, and the host
       aborts an unrelated session. The matcher took aborts and closes only
       with the frame register empty, so the abort and the write that would
       restart the ring both wait for good.
     - high
     - Aborts and closes go ahead while a frame waits. An abort of the
       frame's own session discards it as ``no_burst``, and a closed burst
       does not end while its frame waits.
     - ``matcher_unit`` ``test_abort_other_session_while_frame_waits``,
       ``test_close_while_frame_waits_held``,
       ``test_abort_own_session_while_frame_waits_held``;
       ``top_full_abort_behind_frame_enable`` and
       ``top_full_abort_behind_frame_slverr``
   * - An initiator burst aborted with an exchange past its local outcome
       keeps one record reserved for good, because the scheduler's give-back
       of ``exchanges - count - 1`` counts that exchange twice. The
       scheduler sees neither peer frames nor the burst request's end, so
       no give-back formula of its own is exact.
     - high
     - The matcher, which knows what each burst opened, returns the records
       the burst never writes with its two credits, and the scheduler gives
       back exactly those, for ended and aborted bursts alike.
     - ``matcher_unit`` ``test_burst_unused_records``, ``sched_unit``
       ``test_abort_give_back``, ``top_full_abort_gives_back_space``
   * - Every CIR power word of every chain is 0 (silent or very weak
       tones). The threshold is 0, every sample crosses, and ``snr`` is 32,
       so the chain is credible and an undetectable path gets a time.
     - high
     - The threshold is at least 1, so a sample of power 0 never crosses,
       and a chain with no crossing is not credible.
     - ``fpdet_path`` ``fpdet_zero_power``;
       ``top_*_undetectable_zero_*`` and ``top_*_undetectable_quiet_*``
   * - ``RX_CAL`` of chains 0 and 1 at 20 ns and -20 ns at 160 MHz. The
       calibration offset was scaled by 2^bw in the product's 37 bits and
       wrapped, moving the fit window by 8 samples.
     - high
     - The rounded product is shifted right by 24 - bw in a width one bit
       wider than the product, which is exact for every 16-bit
       calibration at every bandwidth.
     - ``refine_unit`` ``test_calibration_extremes``;
       ``top_full_calibration_offset_bw3``,
       ``top_*_calibration_offset_bw2``
   * - A later scan of the fit whose points tie (a zero residual) took
       point 0, which is no scan point, because only the first scan started
       its best point at 2.
     - medium
     - Every scan starts its best point at its first point.
     - ``refine_unit`` ``test_scan_ties``; ``top_*_scan_tie``
   * - ``rst_n`` falls while a write response, read data, a MAC request or
       a ring burst waits. Those valids came from registers and stayed high
       until the first reset edge, so a master could complete a transfer
       that the block forgets.
     - medium
     - Every valid of the AXI4-Lite slave, the AXI4 master and the MAC
       request port, and the host's internal requests and grants, are gated
       with ``rst_n``. The host's table writes nothing in reset.
     - ``host_full`` ``test_valids_in_reset``, ``test_power_up_valids``,
       ``host_lite`` equivalents, ``sched_*``
       ``test_request_valid_in_reset``; ``top_*_outputs_low_in_reset``
   * - A SLVERR arrives while another ring burst could start. The start
       condition saw the error only from the next edge, so one more burst
       was issued.
     - medium
     - The start condition also reads the error response of its own cycle.
     - ``host_full`` ``test_ring_error_stops_at_once``;
       ``top_full_ring_error_stops_writer``
   * - A ``TX_CAL`` read waits behind TX events, and the host's W beat of a
       following write arrives. The request's data and strobes came from
       the W register whatever the access, so the held read request
       changed.
     - medium
     - The calibration and table requests take data and strobes from the
       request itself, zero for a read, and hold them until acknowledged.
     - ``host_full`` ``test_request_hold``, ``host_lite``
       ``test_lite_request_hold``; ``top_*_calibration_read_then_write``
   * - Power-up from a random state with a reset of one edge. Three
       checkers judged values sampled in the reset cycle or a register not
       yet loaded, and fired on a correct design.
     - low
     - Each such checker judges only values sampled after reset, or a
       register after its first load.
     - ``make test-powerup`` (both builds, seeds 1 to 6)
   * - Noise alone of 45 LSB rms per component on every tone. Almost every
       CIR power word is 0 and a few are 1, so the tail floor rounds to 0, a
       word of 1 crosses the threshold of 1, and ``snr`` over a floor taken
       as 1/16 is 32, above a ``min_snr`` of 27. In the model, 0.5% to 5% of
       such measurements got a time at 64 points, and most at 1024 and 2048
       points.
     - high
     - The detector takes the noise floor as at least one power LSB in its
       threshold, its SNR and the pre-path check, because rounded power
       words measure a floor under one LSB low. A first path under
       ``2^(min_snr / 8)`` LSBs of power is then never credible.
     - ``fpdet_path`` ``fpdet_floor_under_one_lsb``;
       ``top_*_noise_alone_*``; model
       ``test_noise_under_one_lsb_is_never_credible``
   * - Noise alone of 150 to 1,000 LSB rms per component on every tone of
       a 2048-point map (four chains) or a 1024-point map (two chains),
       with the detector registers at reset: tail floors of about 1 to 36
       LSBs at 2048 points and 1 to 74 at 1024.
       At reset ``noise_k`` put the threshold 12 dB over the floor, where a
       crossing reads an ``snr`` of 32 or more, and ``min_snr`` was 27, so
       the threshold alone decided. The largest of 2048 noise words reached
       it on about one chain in 700 to 2,000, and one credible chain gives
       the measurement a time.
     - high
     - ``DET_MIN_SNR`` resets to 48 (18 dB), 6 dB over the reset noise
       threshold. At reset a chain is credible only if the local peak of
       its first crossing reads an ``snr`` of 48 or more, and a first
       crossing whose local peak reads less makes the chain not credible.
     - ``top_*_noise_floor_*``; ``top_*_registers``; ``host_full``
       ``test_reset_values``; ``fpdet_path``
       ``fpdet_floor_under_one_lsb``; model
       ``test_noise_over_one_lsb_is_never_credible``
