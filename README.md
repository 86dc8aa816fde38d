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

The specification is in `doc/interface.rst`, the design in
`doc/architecture.rst`, the review record in `doc/design_review.rst` and the
test plan with the known-issues list in `doc/verification.rst`.

## Running

```
make lint      # Verilator -Wall and slang
make elab      # elaboration check: no latch, loop, undriven or multiply driven net
make test      # reference-model self-tests and every cocotb test
make model     # protocol models (outside CI)
make mutants   # deliberate test bugs from dv/mutants/mutants.tsv
```

`make lint elab test` is the test command that CI (`.ci/run`) runs. Tools and
their versions are listed in `tools/README.rst`.

## Measured results

No figure has been measured yet. Every figure listed here names the make
target that measured it.
