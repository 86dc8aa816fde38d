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
divider and a sequential multiplier with a two-client arbiter.

Memories
--------

Arrays of 4,096 bits or less are built from flops. The refinement's path
list (five paths of 122 bits) is one of them, because in one cycle the fit
reads one path's position while the residual engine reads another path's
coefficients, and the refinement's 8 kbit of macros hold its pulse tables.
Larger arrays go through
``swr_ram_sp`` or ``swr_ram_1r1w``, which tile them onto the ASAP7 fakeram
and fakeregfile macros. The one-port wrapper picks the macro shape that
instantiates the fewest bits, and then the fewest macros. The macro models
in ``rtl/ram`` are for simulation only. Their read data changes only on a
read and holds between reads.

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
