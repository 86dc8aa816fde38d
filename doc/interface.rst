Scrubwren FTM interface specification
=====================================

The engine takes the PHY's frequency-domain channel estimates, turns each
received frame into a first-path arrival time, pairs those times with the
MAC's ranging events, and reports every exchange to the host. This document
specifies what you see at the ports and registers of the two builds, in
enough detail to write a bit-exact model and a testbench from it. The
internal structure is described in the architecture guide.

Everything runs on one clock (``clk``, 425 MHz target) with one synchronous
active-low reset (``rst_n``). All timestamps are 48-bit picosecond values,
and every sum or difference of timestamps is taken modulo 2^48.

Builds
------

.. list-table::
   :header-rows: 1

   * - Feature
     - AP-full (``swr_ftm_full``)
     - AP-lite (``swr_ftm_lite``)
   * - Receive chains
     - 4
     - 2
   * - Largest bandwidth, transform size
     - 160 MHz, 2048 points
     - 80 MHz, 1024 points
   * - Sessions
     - 256
     - 64
   * - Roles
     - responder and initiator
     - responder only
   * - RTT and burst averaging
     - yes
     - no
   * - Result delivery
     - AXI4 ring writer, 128-bit
     - result FIFO read over AXI4-Lite

A measurement whose bandwidth, transform size or chain count exceeds the
build is dropped at admission (``MEAS_DROP_SIZE``). A session written with
the initiator role in AP-lite is refused with SLVERR.

Top-level ports
---------------

Both tops have flat ports. Widths are the same in both builds, and the
AP-lite top has no ``m_axi_*`` ports.

.. list-table:: Clock, reset and PHY ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_tone_tvalid``
     - in
     - 1
     - one tone per beat, never stalled
   * - ``s_tone_tdata``
     - in
     - 32
     - I in [15:0], Q in [31:16], two's complement
   * - ``s_tone_tuser``
     - in
     - 11
     - chain in [1:0], frame tag in [9:2], saturation in [10]
   * - ``s_tone_tlast``
     - in
     - 1
     - last tone of a chain
   * - ``phy_evt_valid``
     - in
     - 1
     - timing event strobe, at least two cycles apart
   * - ``phy_evt_kind``
     - in
     - 1
     - 0 RX start, 1 TX start
   * - ``phy_evt_tag``
     - in
     - 8
     - frame tag
   * - ``phy_evt_bw``
     - in
     - 2
     - 0 20 MHz, 1 40 MHz, 2 80 MHz, 3 160 MHz
   * - ``phy_evt_map``
     - in
     - 3
     - tone map (RX)
   * - ``phy_evt_chain``
     - in
     - 2
     - TX chain (TX), chain count minus one (RX)
   * - ``phy_evt_coarse``
     - in
     - 16
     - coarse sample index, signed
   * - ``phy_evt_toff``
     - in
     - 16
     - PHY timing offset in 1/1024 sample, signed
   * - ``phy_evt_phase``
     - in
     - 12
     - sub-cycle phase of the event in ps, below one clock period
   * - ``phy_cfo_valid``
     - in
     - 1
     - CFO strobe
   * - ``phy_cfo_tag``
     - in
     - 8
     - frame tag
   * - ``phy_cfo_hz``
     - in
     - 24
     - received carrier minus local carrier in Hz, signed

.. list-table:: MAC ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``mac_req_valid`` / ``mac_req_ready``
     - out / in
     - 1
     - send-ranging-frame request
   * - ``mac_req_session``
     - out
     - 8
     - session
   * - ``mac_req_token``
     - out
     - 8
     - token of the frame to send, never 0
   * - ``mac_req_role``
     - out
     - 1
     - 0 responder, 1 initiator
   * - ``mac_req_format``
     - out
     - 8
     - frame format field of the session, passed through
   * - ``mac_req_fu_valid``
     - out
     - 1
     - follow-up stamps present (kept only for a turnaround t4 - t1 under
       2^32 ps). With 0, the three fields below are 0
   * - ``mac_req_fu_token``
     - out
     - 8
     - token of the exchange the stamps belong to
   * - ``mac_req_fu_t1`` / ``mac_req_fu_t4``
     - out
     - 48
     - departure of that frame and arrival of its acknowledgment
   * - ``mac_txd_valid`` / ``mac_txd_ready``
     - in / out
     - 1
     - TX-done event
   * - ``mac_txd_session``, ``mac_txd_token``, ``mac_txd_tag``
     - in
     - 8 each
     - session, token and frame tag of the frame sent
   * - ``mac_txd_kind``
     - in
     - 1
     - 0 our ranging frame, 1 our acknowledgment of a peer's ranging frame
   * - ``mac_txd_status``
     - in
     - 2
     - 0 acknowledged, 1 no acknowledgment, 2 failed, 3 sent (acknowledgments)
   * - ``mac_rx_valid`` / ``mac_rx_ready``
     - in / out
     - 1
     - received-frame event
   * - ``mac_rx_session``, ``mac_rx_token``, ``mac_rx_tag``
     - in
     - 8 each
     - session, token and frame tag of the frame received
   * - ``mac_rx_kind``
     - in
     - 2
     - 0 response (acknowledgment of our frame), 1 peer ranging frame, 2 report only
   * - ``mac_rx_fu_valid``, ``mac_rx_fu_token``
     - in
     - 1, 8
     - follow-up stamps present, and the exchange they name
   * - ``mac_rx_fu_ta`` / ``mac_rx_fu_tb``
     - in
     - 48
     - the peer's departure and arrival stamps of that exchange

The host ports (AXI4-Lite slave, ``irq`` and, in AP-full, the AXI4 ring
master) are specified with the register map below.

Handshake rules
---------------

The PHY ports carry no backpressure. Every unit behind them accepts one beat
or event per cycle. MAC ports use valid/ready. Once valid is asserted, the
payload holds steady until the transfer, and valid does not fall before it.
The block may hold ready low for any number of cycles and never makes ready
depend on the same cycle's valid. No port accepts a transfer while the logic
behind it is in reset or in the initialization sweep. PHY beats and events
that arrive during reset or the sweep are ignored.

.. include:: interface/reset.rst
.. include:: interface/timebase.rst
.. include:: interface/ingest.rst
.. include:: interface/ifft.rst
.. include:: interface/cir.rst
.. include:: interface/refine.rst
.. include:: interface/exchange.rst
.. include:: interface/rtt.rst
.. include:: interface/integrity.rst
.. include:: interface/host.rst
