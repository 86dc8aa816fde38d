Reset and initialization
------------------------

The block has one clock domain and one synchronous reset, so a reset always
covers the whole block. Asserting ``rst_n`` low for at least one clock edge
clears every piece of control state, except that most host configuration
registers take their reset values at the edge after (see the host section).
The contents of RAMs are not reset.

Reset in mid-traffic abandons everything in flight without producing a
record: a measurement in the path, exchanges held by the matcher, queued
sessions and ring writes. The frame table is emptied. Session configuration
survives only in the sense that the session table is swept to its empty
state, so you must write every session again after a reset.

After ``rst_n`` rises the block sweeps the session table, the timing wheel
and the matcher's per-session table to their empty state. The sweep takes at
most 2,100 cycles. During the sweep:

.. list-table::
   :header-rows: 1

   * - Port
     - Behaviour during reset and the sweep
   * - AXI4-Lite registers
     - Answer from the first cycle after reset, with their reset values.
   * - AXI4-Lite table windows
     - Accepted, but the response waits until the sweep has ended.
   * - ``mac_req_valid``
     - Low.
   * - ``mac_txd_ready``, ``mac_rx_ready``
     - Low.
   * - PHY tone stream, timing events, CFO
     - Ignored. A measurement whose first beat arrives before the sweep ends
       is not admitted and is not counted.
   * - AXI4 ring master
     - Idle. The ring stays disabled until the host enables it again.
   * - ``irq``
     - Low.

The status register shows the sweep (see the register map). The first MAC
event is accepted in the first cycle after the sweep ends.

Because AXI requires both ends of a link to share a reset, the interconnect
behind the AXI4 ring port must be reset together with the block. A write
response that arrives while no write is outstanding is ignored and counted.
For an orderly stop you clear the ring enable, which lets the bursts in
flight finish, and then wait for the idle status before asserting reset.
