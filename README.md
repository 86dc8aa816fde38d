# Scrubwren FTM

Scrubwren FTM is a Wi-Fi fine timing measurement engine for access point
SoCs, written in synthesizable SystemVerilog. It turns the PHY's channel
estimates into first-path arrival times, runs ranging sessions with the MAC,
and reports exchanges and burst statistics to the host.

```
 PHY timing events, CFO --> time base, frame table <----------- arrival time
 PHY tones --> ingest --> IFFT --> CIR power --> first-path detector --> refinement
                 ^  record buffers, replay for the zoom --> IFFT ----------^
 MAC TX-done, RX events --> matcher <--> frame table
 scheduler --> MAC send requests;  matcher --> scheduler (outcomes, follow-up stamps)
 matcher --> RTT and averaging (AP-full) --> host records <-- matcher
 host AXI4-Lite <--> registers, session, tone-map and pulse-table windows
 host --> result FIFO (AP-lite) or AXI4 ring writer (AP-full), irq
```

## Features

- One clock, one synchronous reset, 425 MHz target on ASAP7.
- AP-full: four chains, up to 160 MHz (2048-point CIR), 256 sessions,
  responder and initiator roles, RTT and burst averaging, AXI4 128-bit ring
  writer.
- AP-lite: two chains, up to 80 MHz (1024-point CIR), 64 sessions, responder
  role, result FIFO read over AXI4-Lite.
- Ranging-integrity checks that flag an implausibly early first path: a
  first path far ahead of its chain's peak, one chain far ahead of the
  others, and energy ahead of the first path (both builds), and an RTT
  below a floor (AP-full, initiator role). Each has its own enable,
  threshold, cause bit in the records, counter and the `INTEGRITY`
  interrupt. A flagged result keeps its time.

The specification is in `doc/interface.rst`, the design in
`doc/architecture.rst`, the review record in `doc/design_review.rst` and the
test plan with the known-issues list in `doc/verification.rst`.

## Running

```
make lint      # Verilator -Wall and slang on both builds and the common blocks
make elab      # elaboration check: no latch, loop, undriven or multiply driven net
make -j$(nproc) test   # reference-model self-tests and every cocotb test, top-level suites in shards
make test-NAME         # one suite whole, for example make test-top_full
make formal    # SymbiYosys proofs of the scheduler and the matcher
make -j$(nproc) coverage  # line and branch coverage of the same tests on Verilator
make -j$(nproc) mutants   # deliberate test bugs from dv/mutants/mutants.tsv
make accuracy  # the 60 target channels through both tops (outside CI)
make model     # Murphi protocol models (outside CI, needs the rumur package)
make synth     # synthesis of both builds for ASAP7, clock gating on (outside CI)
make pnr       # layout of each build whole, with a summary per corner (outside CI)
make pnr-units # layout of each unit of both builds alone, and of the ingest's parts (outside CI)
make equiv-NAME     # equivalence of a laid-out unit or build with its RTL (outside CI)
make equiv-top-BUILD  # equivalence of the top's own logic, units as black boxes (outside CI)
make equiv-top-swr_ingest_BUILD  # the same for the ingest's own logic, its parts as black boxes
make gate      # gate-level runs of the synthesized builds (outside CI)
make gate-routed  # the same runs on the routed netlists of make pnr (outside CI)
```

The test command of CI (`.ci/run`) runs every check of CI in one make
schedule, longest jobs first, and then reads the results:

```
make -k -j$(nproc) --output-sync=target ci-jobs
make ci-report
```

The schedule holds lint, the elaboration check, every test, the formal
proofs, coverage and one job per mutant. Tools and their versions are listed
in `tools/README.rst`.

## Release

This is release 1.2 (`VERSION` reads 0x00010002). Since release 1.1 the
units have been reworked for area. Every statistics counter sits in one
register file in the host, fed by one-cycle event pulses from the units,
the IFFT's delay lines of 4 and 8 samples sit in flops, and the matcher
keeps its slot words, timeout stamps and burst table in a register file that
only its pipeline reads, one slot a pass. AP-full is still over its cell
target (see Measured results). These changes show at the ports in the
counters (Counters in the host section of `doc/interface.rst`):

- every counter includes an event in every read that executes 48 or more
  cycles after it, where release 1.1 stepped the unit counters one cycle
  after their events and the host's own counters 3 or 7 cycles after;
- a counter read answers one cycle later than other registers;
- a counter read in the first 32 cycles after reset answers zero;
- the `DROP` interrupt cause is decided when a drop counter is written.

They show in the matcher's exchange rules too (the matcher section of
`doc/interface.rst`):

- a timeout ticks at 4 cycles or more, so a timeout under 512 cycles ends up
  to 3 x 4 + 340 cycles late, and no timeout can be missed however long the
  host holds records;
- an initiator exchange whose follow-up has arrived is never ended
  `NO_REPORT`; the next frame waits until an exchange ends and its lane is
  free;
- a peer frame that waits for its lane waits in a register with `rx.ready`
  low, while TX-done events, aborts, closes and the other commands go on, and
  an abort of its session discards it as `no_burst`;
- a frame takes a lane that holds no open exchange and whose last record is
  accepted, the primary when both qualify.

A fault of release 1.1 is fixed: a session reopened by the scheduler right
after an abort, while the aborted burst's slots were still ending, made the
aborted burst lose its matcher credits or send a burst end. The aborted
burst now returns its credits once and sends no burst end.

Faults of release 1.2 are fixed since its sign-off, and the fixes show at
the ports (the sections of `doc/interface.rst` named in brackets):

- every valid output of the AXI4-Lite slave, the AXI4 master and the MAC
  request port is low while `rst_n` is low (Reset and initialization);
- a host action on a session whose entry waits at the queue head for
  credits or result space goes ahead at once, and an abort or delete drops
  the entry (scheduler, Abort and delete);
- the matcher returns the result records that a burst never writes with
  its two credits, and the scheduler gives back exactly those, also for an
  aborted burst (scheduler and matcher);
- the detector takes the noise floor as at least one power LSB and its
  threshold as at least 1, so a chain whose CIR power is 0, or noise alone
  whose tail floor lies under one LSB, gives no credible first path and
  such a measurement is invalid (detector);
- `DET_MIN_SNR` resets to 48 (18 dB), 6 dB over the reset noise
  threshold, so that noise alone is not credible at the reset registers.
  In the model's sweep of 45,272 chains of noise alone over floors of one
  LSB and more, the largest `snr` was 35. A chain whose first crossing has
  its local peak under 48, which includes every first path under 64 LSBs
  of power, is not credible at reset (CIR section, Operating point);
- the refinement's calibration offset is exact for every pair of `RX_CAL`
  values, and every scan of the fit starts at its first point (refinement);
- the ring writer starts no burst in the cycle after an error response, and
  the host holds its calibration and table requests until they are
  acknowledged (host).

Release 1.1 had changed these at the ports, against release 1.0:

- a responder's follow-up stamps are dropped after a turnaround of 2^32 ps
  or more;
- the calibration and tone-map registers answer two cycles later, because
  they sit in a register file;
- a measurement whose frame-table read meets TX events in both of its read
  steps is dropped as busy;
- the integrity registers at 0x0440 to 0x0454, counters 32 to 35 and
  interrupt cause 6, the cause bits in the exchange record (whose
  `burst_seq` now keeps 12 bits) and in the summary with its count of
  exchanges left out;
- an initiator exchange goes to the averaging unit before its record;
- the matcher takes a new open's slot in its pipeline, and MAC events wait
  while an open waits for the pipeline;
- a session whose burst has no exchange or more than 32 is refused at its
  start.

Every feature listed above is in the RTL of both builds and is exercised by
the top-level suites. The targets that are missed, and every other known
issue, are listed in `doc/verification.rst`.

## Measured results

Each figure names the make target that measured it and, below the table,
its commit. Targets are the customer's. The known-issues list in
`doc/verification.rst` lists every target that is missed.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| First-path error, 60 target channels, AP-full (4 chains) | 0.3 ns RMS, 0.6 ns 95th percentile | missed: 13.035 ns RMS, 0.363 ns 95th percentile, no invalid result, the RTL equal to the model. Four further draws of 60 channels give 0.332 to 0.441 ns RMS in the model | `python3 -m swrmodel.accuracy`, `make accuracy` |
| First-path error, 60 target channels, AP-lite (2 chains) | 0.3 ns RMS, 0.6 ns 95th percentile | missed: 13.029 ns RMS, 0.251 ns 95th percentile, no invalid result, the RTL equal to the model. Four further draws of 60 channels give 0.162 to 0.980 ns RMS in the model, one result invalid | `python3 -m swrmodel.accuracy --chains 2`, `make accuracy` |
| Integrity causes on the 60 target channels, both builds, default thresholds | none | missed: the pre-path cause on one channel (seed 1058), whose first path is an echo | `python3 -m swrmodel.accuracy`, `make accuracy` |
| Latency, 160 MHz, 4 chains, first beat to arrival time | 40,000 cycles | at most 34,800 cycles over four channels, one of them at the fit's cap | `make test-top_perf` |
| Throughput, 20 measurements 42,500 cycles apart | no drop | no drop, 20 of 20 accepted, worst latency 34,109 cycles | `make test-top_perf` |
| Backlog at line rate, 4 chains at 2048 points, crossing 16 blocks before the peak | no drop | no drop, high-water mark 365 of 512 | `make test-top_perf` |
| Backlog at line rate, every chain at the detector's longest hold | no drop | no drop, high-water mark 487 of 512 (see the known issues for the specified bound) | `make test-top_perf` |
| IFFT SQNR against NumPy, full-scale random input | 60 dB | 78.6 dB at 64 points to 65.6 dB at 2048 points | `make test-ifft_core` |
| Line and branch coverage of the RTL by every test | 90% of lines and branches, the test plan's cover points | 96.1% of lines, 96.5% of branches, 41 of 41 cover points | `make coverage` |
| Deliberate test bugs | 30, each killed or proved equivalent, at most two waived | 28 of 30 killed by a check (a test's assertion, a checker's assertion or the cycle watchdog), 2 waived as equivalent with their reasons | `make mutants` |
| Standard cells, AP-full | under 80,000 | 81,175 (missed), with clock gating | `make synth` |
| SRAM macro bits, AP-full | under 360 kbit | 358.6 kbit | `make synth` |
| Worst setup slack at 425 MHz before layout | 0 ps or more | AP-full +45.4 ps, AP-lite +35.3 ps, no failing endpoint | `make synth` |
| Standard cells and SRAM, AP-lite | none given | 65,917 cells, 273.1 kbit | `make synth` |
| Layout of each build whole, WC and BC corners | every net routed, no DRC violation, setup and hold slack 0 or more | met, with no DRC violation and no unrouted net. Worst setup and hold slack over both corners: AP-full +164.7 ps and +7.8 ps, AP-lite +215.7 ps and +12.0 ps | `make pnr` |
| Routed netlists equal to the RTL | proved | signed off unit by unit, because every proof of a whole build ran out of its budget on earlier RTL and the requirements allow a block past 40,000 cells to be signed off so. Every unit of both builds was laid out alone at its build's parameters from one configuration and constraint file (the host's, the detector's and the CIR power unit's layouts with the later setup margin of 50 ps), and the synthesized and routed netlists of each were proved equal to its RTL, the ingest by its five parts and its own logic (the coefficient part with its sine table's open entries as don't-care). The top's own logic was proved with the units as black boxes | `make pnr-NAME`, `make equiv-NAME`, `make equiv-top-BUILD`, `make equiv-top-swr_ingest_BUILD` |
| Gate level, routed and synthesized netlist of each build | the synthesized netlist passes one top-level test and leaves reset from x with every control output known | passed on both builds and both netlists: the reset check from x, and the responder exchange from a random two-state start, whose 3 records (1 completed measurement) matched the model | `make gate-routed`, `make gate` |
| Formal proofs | the scheduler never double-issues a session and dispatches each due session within a bound; a bounded proof states its depth | 11 of 13 tasks pass: the scheduler's rules proved unbounded in both roles at two sizes, and the matcher's exactly-once record check bounded to depth 32 in both builds. On the matcher's pass pipeline depth 32 no longer holds a record of each session, and the two cover tasks that show the depth's reach fail and are listed as known. The matcher's unbounded proof gives no verdict and runs outside CI | `make formal` |
| CI time, clean `.ci/run` | about half an hour | 1,284 s on 8 cores (mean load 8.0), 584 tests passed and the 5 listed failures (4 of them the model's accuracy self-tests); the formal job, at 1,024 s, and the coverage job of the AP-full top, at 1,000 s, are the longest | `.ci/run` |

The synthesis, layout, equivalence and gate-level figures were measured on
commit 7fd9ea3, which holds release 1.2 (commit d6e61ff) with the fixes
listed in Release and 50 ps of setup margin in the layout's repairs. No ECO
was made: both builds were laid out anew. The host was laid out alone and
proved on 7fd9ea3, the detector and the CIR power unit on commit 7d7bb31,
the scheduler and matcher on commit a5a3464, and the refinement on commit
e754d11. The RTL of those units is the same on 7fd9ea3. The other units'
layouts and proofs are those of release 1.2, on d6e61ff, f96cec6 (the
matcher as it then stood) and ce36369, whose RTL of those units is
unchanged since. A change as small as the `VERSION` constant moved AP-full
by 759 cells in release 1.2's runs, so a few hundred cells between runs are
within the spread of synthesis. The formal, coverage, mutant, latency,
throughput, backlog, SQNR and CI figures come from `.ci/run` on a clean
clone of commit affac6e. The accuracy figures are those of `make accuracy`
on commit 7fd9ea3, with every record equal to the reference model.
Its target set spans the whole channel class of the accuracy target: the
direct path lies 0 to 6 dB below the strongest of one to five echoes 10 to
200 ns after it. Earlier runs (commit 4a7f0cd) used a set whose echo powers
lay -12 to +6 dB about the direct path, and met the target there. The runs,
the class's ranges and the miss are given in `doc/verification.rst`.
