Host interface
--------------

The host sees the engine through one AXI4-Lite slave with 32-bit data and a
16-bit byte address, an interrupt line ``irq`` and, in AP-full, an AXI4
master that writes result records into a ring in host memory. Configuration
and status live in flops inside the host interface (``swr_host``), except
the RX calibration and the tone-map descriptors, which it keeps in a
register file that the units read one entry at a time. The session contexts, the tone-map codes and the pulse tables live in the RAMs
of the scheduler, the ingest and the refinement, and you reach them through
address windows. Results are 256-bit records. AP-lite keeps them in a FIFO
that you read over AXI4-Lite, and AP-full writes them into the ring.

Every register is 32 bits wide and word aligned. Address bits [1:0] are
ignored. Fields not listed read as zero, and writes to them are ignored.

Host ports
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``s_axil_awaddr``, ``s_axil_araddr``
     - in
     - 16
     - byte address
   * - ``s_axil_awprot``, ``s_axil_arprot``
     - in
     - 3
     - ignored
   * - ``s_axil_wdata``, ``s_axil_rdata``
     - in, out
     - 32
     - write and read data
   * - ``s_axil_wstrb``
     - in
     - 4
     - byte strobes
   * - ``s_axil_bresp``, ``s_axil_rresp``
     - out
     - 2
     - 0 OKAY, 2 SLVERR
   * - ``s_axil_*valid``, ``s_axil_*ready``
     - 
     - 1
     - AXI4-Lite handshakes of the five channels
   * - ``irq``
     - out
     - 1
     - level interrupt, high while an enabled cause is set
   * - ``m_axi_awaddr``
     - out
     - 64
     - ring slot address (AP-full)
   * - ``m_axi_awlen``, ``m_axi_awsize``, ``m_axi_awburst``
     - out
     - 8, 3, 2
     - always 1, 4 and 1 (two 16-byte beats, incrementing)
   * - ``m_axi_awcache``, ``m_axi_awprot``
     - out
     - 4, 3
     - from ``RING_CTRL``
   * - ``m_axi_wdata``, ``m_axi_wstrb``, ``m_axi_wlast``
     - out
     - 128, 16, 1
     - record beats, all strobes set, last on the second beat
   * - ``m_axi_bresp``
     - in
     - 2
     - write response
   * - ``m_axi_awvalid``/``awready``, ``wvalid``/``wready``, ``bvalid``/``bready``
     - 
     - 1
     - AXI4 handshakes, ``m_axi_bready`` is high outside reset

The AXI4 master has no ID signals and no read channels.

Inside the core, ``swr_host`` connects to the other units through these
ports.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``cfg``
     - out, ``core_cfg_t``
     - the configuration registers below
   * - ``time_now``, ``time_epoch``
     - in, 48 and 4 bits
     - current time and trim epoch from the time base
   * - ``sweep_busy``
     - in
     - the scheduler or the matcher is sweeping its tables
   * - ``tb_cnt_event``, ``ingest_cnt_event``, ``match_cnt_event``,
       ``avg_cnt_event``
     - in, event structs
     - one-cycle counter events of the units, see Counters
   * - ``sess_win``, ``tone_win``, ``pulse_win``
     - ``swr_win_if.host``
     - table windows of the scheduler, the ingest and the refinement
   * - ``cal_win``
     - ``swr_cal_if.host``
     - the TX calibration table in the time base
   * - ``tbl_admit``, ``tbl_toa``, ``tbl_detect``, ``tbl_refine``
     - ``swr_tbl_rd_if.store``
     - read ports of the calibration and tone-map table for the ingest's
       admission, the time base's arrival time, the detector and the
       refinement
   * - ``xrec``, ``srec``
     - ``swr_vr_if.dst``, 256 bits
     - exchange records from the matcher, burst summaries from the averaging
       unit
   * - ``xrec_done_valid``, ``xrec_done_session``, ``xrec_done_token``
     - out, 1, 8 and 8 bits
     - an exchange record was accepted
   * - ``credit``
     - ``swr_credit_if.host``
     - result space and reservations

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - AP-full
     - AP-lite
     - Meaning
   * - ``NUM_CHAINS``, ``LOG2N_MAX``, ``NUM_SESSIONS``
     - 4, 11, 256
     - 2, 10, 64
     - build limits shown in ``BUILD``
   * - ``HAS_INIT``, ``HAS_AVG``, ``HAS_RING``
     - 1, 1, 1
     - 0, 0, 0
     - initiator role, averaging unit, ring writer instead of the FIFO
   * - ``FIFO_RECORDS``
     - 
     - 32
     - result FIFO depth in records
   * - ``RING_BURSTS``
     - 4
     - 
     - ring bursts in flight, also the records held in the host

AXI4-Lite transfers
~~~~~~~~~~~~~~~~~~~

Each of the AW, W and AR channels has a holding register, and its ready is
high while that register is empty. One write and one read can be in progress
at the same time. A write executes once its address and data are both held
and no write response is waiting. A read executes once its address is held
and no read data is waiting. A register access completes in the cycle it
executes, and BVALID or RVALID rises in the next cycle. ``s_axil_rdata`` is
defined only while RVALID is high. A read accepted in
cycle n therefore returns RVALID in cycle n+2 at the earliest. A window
access completes when the owning unit acknowledges it.

A read and a write can execute in the same cycle. On one register the read
returns the value from before the write. Window accesses are served one at a
time, and when a read and a write both wait to start one in the same cycle,
the write is started first. When hardware sets an interrupt cause in the
same cycle as a write clears it, the cause stays set.

A write is refused with SLVERR and has no effect in the following cases:

* the address is not mapped in this build, or the register is read-only,
* the register needs all four strobes (marked "full" in the tables below)
  and ``s_axil_wstrb`` is not 4'b1111,
* the write is forbidden in the present state, as given in the register
  description,
* the owning unit answers a window write with an error (for example a write
  to the configuration of a live session).

Registers without the "full" mark take byte strobes, and bytes whose strobe
is low keep their value. A read of an unmapped address, of a write-only
window, or a window read answered with an error returns SLVERR with zero
data.

Register map
~~~~~~~~~~~~

Types are RO (read-only), RW, W1C (write one to clear) and WO (write-only,
reads back the last value written). Reset values are hexadecimal.

.. list-table:: Identification, control and status
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 53575246
     - block identifier
   * - 0x0004
     - ``VERSION``
     - RO
     - 00010002
     - register map version 1.2
   * - 0x0008
     - ``BUILD``
     - RO
     - build
     - [2:0] chains, [7:4] largest log2 N, [16:8] sessions, [20] initiator role,
       [21] averaging present, [22] ring writer present
   * - 0x000C
     - ``CTRL``
     - RW
     - 3
     - [0] ingest enable, [1] refinement enable, [2] exchange enable
   * - 0x0010
     - ``STATUS``
     - RO
     - 0
     - [0] initialization sweep running, [1] window access in progress
   * - 0x0014
     - ``SPACE``
     - RO
     - 
     - [11:0] result space that can still be reserved
   * - 0x0018
     - ``RESERVED``
     - RO
     - 0
     - [16:0] records reserved and not yet accepted
   * - 0x0020
     - ``TIME_LO``
     - RO
     - 
     - current time [31:0], and the read latches ``TIME_HI``
   * - 0x0024
     - ``TIME_HI``
     - RO
     - 0
     - [15:0] time [47:32] and [31:28] trim epoch, as latched by the last
       ``TIME_LO`` read
   * - 0x0030
     - ``IRQ_STATUS``
     - W1C
     - 0
     - interrupt causes, see below
   * - 0x0034
     - ``IRQ_ENABLE``
     - RW
     - 0
     - one enable per cause
   * - 0x0040
     - ``COAL_COUNT``
     - RW
     - 8
     - [7:0] records per interrupt, 0 counts as 1
   * - 0x0044
     - ``COAL_TIME``
     - RW
     - A604
     - [23:0] cycles from the first uncounted record to the interrupt, 0 off
   * - 0x0048
     - ``DROP_THRESH``
     - RW
     - 1
     - [31:0] drop counter value that raises the drop cause, 0 off

``VERSION`` reads 00010002, release 1.2 of the register map, whose
counters are kept in the counter file with the read timing of Counters.
Release 1.1 added the integrity registers, counters and interrupt cause to
release 1.0.

``TIME_LO`` and ``TIME_HI`` give a coherent 48-bit time. Read ``TIME_LO``
first. It returns the low word of the time base's current time and, in the
same cycle, copies the high 16 bits and the trim epoch into ``TIME_HI``.
The value is the time the time base shows in the cycle the read executes.

The enables in ``CTRL`` drive ``ingest_cfg.enable``, ``refine_cfg.enable``
and ``xchg_cfg.enable``. Exchanges are disabled after reset, so no session
runs until you set bit 2.

.. list-table:: Time base
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x0100
     - ``TB_INCR_FRAC``
     - RW
     - F0F0F0F1
     - staged fraction of the increment per cycle, in 2^-32 ps
   * - 0x0104
     - ``TB_INCR_INT``
     - RW, full
     - 930
     - [15:0] whole picoseconds per cycle, the write commits both halves
   * - 0x0108
     - ``TB_RATE_TRIM``
     - RW
     - 0
     - signed change of the fraction, in 2^-32 ps per cycle
   * - 0x010C
     - ``TB_PHASE_TRIM``
     - WO, full
     - 0
     - signed phase step in ps, applied once per write
   * - 0x0110
     - ``TB_LOAD_LO``
     - RW
     - 0
     - staged load value [31:0]
   * - 0x0114
     - ``TB_LOAD_HI``
     - RW, full
     - 0
     - [15:0] load value [47:32], the write loads the counter

The reset increment is 2352.941176 ps, one period of 425 MHz. A write to
``TB_INCR_FRAC`` alone changes nothing. A write to ``TB_INCR_INT`` makes the
time base take the new whole part and the staged fraction from the next
cycle, so the increment never changes half at a time. A write to
``TB_PHASE_TRIM`` drives ``phase_trim_ps`` and pulses ``phase_trim_stb`` for
one cycle, the cycle after the write executes. A write to ``TB_LOAD_HI``
drives ``load_value`` with the high half written and ``TB_LOAD_LO``, and
pulses ``load_stb`` the same way. The time base section gives what the
trim and the load do to the counter and the epoch.

.. list-table:: Calibration
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x0200 + 4 x (4 x chain + bw)
     - ``TX_CAL``
     - RW
     - 0
     - [15:0] signed TX latency in ps of chain 0 to 3 at bandwidth 0 to 3
   * - 0x0240 + 4 x (4 x chain + bw)
     - ``RX_CAL``
     - RW
     - 0
     - [15:0] signed RX latency in ps

The ``RX_CAL`` entries are entries 0 to 15 of the calibration and tone-map
table below, at index 4 x chain + bw. The ``TX_CAL`` entries are kept by the time
base. An access to ``TX_CAL`` takes byte strobes like a register but
completes like a window access, as one request on ``cal_win`` that carries
the entry index, the low 16 data bits and strobes 1 and 0, and the response
waits for its acknowledgment (two cycles with an idle frame table). It does
not wait for the initialization sweep. Bits [31:16] read as zero. AP-lite
maps all four chains, and chains 2 and 3 are unused there.

.. list-table:: Ingest and tone maps
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x0300
     - ``INGEST_CTRL``
     - RW
     - 1000
     - [15:0] gap limit in cycles
   * - 0x0380 + 8 x map
     - ``MAP_CTRL``
     - RW
     - 0
     - [0] valid, [7:4] log2 N, [28:16] base in the code table
   * - 0x0384 + 8 x map
     - ``MAP_SIZE``
     - RW
     - 0
     - [11:0] tone count, [26:16] taper length in bins

``MAP_CTRL`` and ``MAP_SIZE`` of map m are the two halves of table entry
16 + m, which the ingest's admission reads once per measurement.
Change a map only while no measurement uses it. A map is valid only after
you write its ``MAP_CTRL`` with bit 0 set, because reset clears every
descriptor.

Calibration and tone-map table
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The RX calibration and the tone-map descriptors share one 32x46 register
file of 24 entries. Each unit reads the one entry it needs through a read
port of its own (``swr_tbl_rd_if``). Your register accesses to ``RX_CAL``,
``MAP_CTRL`` and ``MAP_SIZE`` go through the same register file, so they
keep their addresses, fields and byte strobes, but they complete like a
window access.

.. list-table:: Table entries
   :header-rows: 1

   * - Entry
     - Bits
     - Content
   * - 4 x chain + bw (0 to 15)
     - [15:0]
     - signed RX latency in ps (``RX_CAL``)
   * - 16 + map (16 to 23)
     - [40:0]
     - ``tone_map_cfg_t``: [40] valid, [39:36] log2 N, [35:23] base,
       [22:11] tone count, [10:0] taper length

Other bits read as zero. A write changes only the bits of the register
fields whose byte strobe is set, so a write to ``MAP_SIZE`` leaves the
``MAP_CTRL`` half of the entry as it was.

.. list-table:: Read port ``swr_tbl_rd_if``
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``req``
     - client
     - 1
     - read request, held with ``index`` until ``gnt``
   * - ``index``
     - client
     - 5
     - entry to read
   * - ``gnt``
     - store
     - 1
     - the request is taken in this cycle
   * - ``rvalid``
     - store
     - 1
     - ``rdata`` holds the entry, exactly ``TBL_RD_LATENCY`` = 1 cycle after
       ``gnt``
   * - ``rdata``
     - store
     - 46
     - entry read, valid only with ``rvalid``

One read is granted per cycle, by fixed priority. A client may raise its
next request in the cycle after its grant. The worst waits below hold
because no client asks more than twice in any six cycles (one admission
read per measurement, one arrival-time read per result, one detector read
per chain, two refinement reads per measurement).

.. list-table:: Table clients
   :header-rows: 1

   * - Priority
     - Client
     - Read step
     - Worst wait for the grant
     - Cycles added
   * - 1
     - ingest admission (``tbl_admit``)
     - one descriptor per measurement, during the input delay
     - 0, ``gnt`` in the cycle of ``req``
     - none
   * - 2
     - arrival time (``tbl_toa``)
     - the cycle after the frame-table entry gives the bandwidth, for the
       subtraction at least eight cycles later
     - 1
     - none
   * - 3
     - detector (``tbl_detect``)
     - the cycle after it takes a chain, for the chain comparison after
       the two threshold products
     - 2
     - none
   * - 4
     - refinement (``tbl_refine``)
     - the detector's chain, then the best chain, once the best chain is
       known
     - 3 per read
     - 3 per measurement, plus any wait
   * - 5
     - your register access
     - one read or one write per access
     - 5
     - 2 on the response, against a plain register

The refinement needs both entries before its first step, so the two reads
lengthen its step T_BEST from one cycle to four when the port is free. A
host write is granted only in a cycle with no unit read, so no read meets a
write to the same entry.

After reset the host interface clears the table, one entry per cycle, for
24 cycles. A unit read in those cycles returns zero, so every calibration
reads as zero and every tone map as invalid until you write it. A register
access to the table waits for the clear to end. The clear does not show in
``STATUS``, and it ends long before the initialization sweep of the
scheduler and the matcher.

.. list-table:: CIR, detector and refinement
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x0400
     - ``CIR_TAIL``
     - RW
     - 80200
     - [10:0] ``tail_start``, [19:16] ``tail_log2len``
   * - 0x0404
     - ``DET_NOISE_K``
     - RW
     - 1000
     - [15:0] ``noise_k``
   * - 0x0408
     - ``DET_PEAK_F``
     - RW
     - 2027
     - [15:0] ``peak_f``
   * - 0x040C
     - ``DET_WINDOW``
     - RW
     - 400040
     - [10:0] ``window``, [26:16] ``precursor``
   * - 0x0410
     - ``DET_MIN_SNR``
     - RW
     - 30
     - [7:0] ``min_snr``
   * - 0x0420
     - ``REFINE_CTRL``
     - RW
     - 8180008
     - [7:0] ``fit_tol`` in 1/8 sample, [31:16] ``path_thresh``

The fields drive ``cir_cfg``, ``det_cfg`` and ``refine_cfg`` unchanged. Their
formats are given in the CIR and refinement sections. The reset values are
the ones the refinement's model study fixed for 80 MHz channels at 1024
points: k of 12 dB, f of -9 dB, a search window and pre-cursor span of 64
samples, a credible path at -15 dB and a noise tail of 256 samples from
index 512. The tail start is taken modulo N, so program ``CIR_TAIL`` for
other transform sizes.

The reset minimum SNR is 18 dB (48), 6 dB over the reset noise threshold,
so that noise alone is not credible at reset (see Operating point in the CIR
section).

.. list-table:: Ranging integrity
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Drives
   * - 0x0440
     - ``INTEG_CTRL``
     - RW
     - ``det_cfg.lead_en``, ``spread_en`` and ``prepath_en``,
       ``avg_cfg.rtt_floor_en``
   * - 0x0444
     - ``INTEG_LEAD``
     - RW
     - ``det_cfg.lead_span``
   * - 0x0448
     - ``INTEG_SPREAD``
     - RW
     - ``det_cfg.spread_ps``
   * - 0x044C
     - ``INTEG_PREPATH``
     - RW
     - ``det_cfg.prepath_span`` and ``prepath_guard``
   * - 0x0450
     - ``INTEG_PREPATH_K``
     - RW
     - ``det_cfg.prepath_k``
   * - 0x0454
     - ``INTEG_RTT_FLOOR``
     - RW
     - ``avg_cfg.rtt_floor``

The section Ranging integrity gives the fields, reset values and meaning of
these registers. The fields drive ``det_cfg`` and ``avg_cfg`` unchanged. AP-lite
has no RTT floor, so there bit 3 of ``INTEG_CTRL`` and the whole of
``INTEG_RTT_FLOOR`` read as zero, writes to them complete with OKAY and
change nothing, and ``rtt_floor_en`` and ``rtt_floor`` are zero.

.. list-table:: Exchanges and averaging
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x0480
     - ``XCHG_TICK``
     - RW
     - A604
     - [19:0] timing-wheel tick in cycles (100 us)
   * - 0x0484
     - ``XCHG_TIMEOUT``
     - RW
     - 40D990
     - [23:0] exchange timeout in cycles (10 ms)
   * - 0x0488
     - ``XCHG_REPORT_TIMEOUT``
     - RW
     - FFFFFF
     - [23:0] report timeout in cycles
   * - 0x0490
     - ``AVG_TRIM``
     - RW
     - 20
     - [7:0] fraction trimmed from each end, in 1/256
   * - 0x0494
     - ``AVG_CARRIER_RECIP``
     - RW
     - 0
     - reciprocal carrier frequency, format in the RTT section

The fields drive ``xchg_cfg`` and ``avg_cfg``. In AP-lite ``AVG_TRIM`` and
``AVG_CARRIER_RECIP`` read and write as in AP-full and drive nothing. A zero carrier reciprocal
turns the clock-ratio correction off, so program it for the channel in use.

Counters
~~~~~~~~

The counter block at 0x0500 holds 36 read-only 32-bit counters at
0x0500 + 4 x index, up to 0x058C. Thirty indices have a counter. The others
read zero, and the addresses from 0x0590 to 0x05FC are not mapped. Every
counter is kept in one 32-row register file in the host interface, the
counter file. The units and the host interface signal each counted event as
a one-cycle pulse, and the file adds the pulses up. The matcher's counters
13 to 18 saturate at 65,535, so their upper 16 bits read zero. Every other
counter wraps at 2^32. Counters are cleared only by reset.

.. list-table::
   :header-rows: 1

   * - Index
     - Row
     - Name
     - Counts
     - Fastest source
     - Pending bits
   * - 0 to 6
     - 0 to 6
     - ``DROP_BUSY``, ``DROP_NOEVT``, ``DROP_MAP``, ``DROP_SIZE``,
       ``DROP_OVFL``, ``DROP_COUNT``, ``DROP_INCMP``
     - measurements dropped, one counter per cause ``MEAS_DROP_*``
     - ingest, one a cycle
     - 6
   * - 7, 8
     - 7, 8
     - ``MEAS_DONE``, ``MEAS_INVALID``
     - measurement results with a valid and an invalid first path
     - time base, one result in 16 cycles
     - 2
   * - 9, 10
     - 9, 10
     - ``FTAB_EVICT``, ``FTAB_CLAIM_LOST``
     - frame-table entries reallocated while unclaimed or while claimed
     - time base, one timing event in 2 cycles
     - 5
   * - 11
     - 11
     - ``FTAB_ORPHAN``
     - CFO values and results that found no entry
     - time base, two a cycle (a CFO value and a result)
     - 7
   * - 12
     - 12
     - ``INGEST_MARK_LOST``
     - frame-table status marks the ingest could not place
     - ingest, two a cycle
     - 7
   * - 13 to 18
     - 13 to 18
     - ``MATCH_DUP``, ``MATCH_STALE``, ``MATCH_OOO``, ``MATCH_NO_BURST``,
       ``MATCH_UNMATCHED``, ``MATCH_PROTOCOL``
     - the matcher's discards and errors, saturating at 65,535
     - matcher, one a cycle
     - 6
   * - 19
     - 19
     - ``AVG_BURSTS``
     - burst summaries produced (AP-full, zero in AP-lite)
     - averaging, one summary accepted in 6 cycles
     - 4
   * - 20
     - 20
     - ``AVG_ORPHANS``
     - averaging transfers for no known burst (AP-full, zero in AP-lite)
     - averaging, one a cycle
     - 6
   * - 24, 25
     - 21, 22
     - ``HOST_EXCHANGES``, ``HOST_SUMMARIES``
     - exchange records and burst summaries accepted
     - host, one record accepted in 6 cycles
     - 4
   * - 26
     - 23
     - ``HOST_DELIVERED``
     - records delivered (complete in the FIFO, or confirmed in the ring)
     - host, one a cycle
     - 6
   * - 27
     - 24
     - ``HOST_RING_ERR``
     - ring write responses with an error (zero in AP-lite)
     - host, one a cycle
     - 6
   * - 28
     - 25
     - ``HOST_STRAY``
     - ring write responses with no write outstanding (zero in AP-lite)
     - host, one a cycle
     - 6
   * - 32 to 35
     - 26 to 29
     - ``INTEG_LEAD``, ``INTEG_SPREAD``, ``INTEG_PREPATH``,
       ``INTEG_RTT_FLOOR``
     - exchange records accepted with cause bit 0, 1, 2 or 3 of their
       integrity field set, as given in Ranging integrity (counter 35 in
       AP-full, zero in AP-lite)
     - host, one record accepted in 6 cycles
     - 4

Rows 30 and 31 hold no counter. A counter that a build does not have reads
zero, because no event ever reaches its row.

Counting an event
^^^^^^^^^^^^^^^^^

Each unit registers its event pulses (ports ``cnt_event`` of the time base,
the ingest, the matcher and the averaging unit), so a pulse reaches the host
interface in the cycle after its event. The host interface registers its own
events in the same way: a record accepted on ``xrec`` or ``srec``, a record
delivered, and a ring write response with an error or with no write
outstanding. The units' pulses arrive on these ports of ``swr_host``.

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Rows
   * - ``tb_cnt_event``
     - ``tb_cnt_evt_t``
     - 7 to 11 (``orphan_cfo`` and ``orphan_result`` both count in row 11)
   * - ``ingest_cnt_event``
     - ``ingest_cnt_evt_t``
     - 0 to 6 (``drop``, bit 0 for ``MEAS_DROP_BUSY``) and 12 (the two
       ``mark_lost`` bits, one lost mark each)
   * - ``match_cnt_event``
     - ``mtch_cnt_evt_t``
     - 13 to 18
   * - ``avg_cnt_event``
     - ``avg_cnt_evt_t``
     - 19 and 20 (tied low in AP-lite)

Every row has a pending count, to which the pulses of its counter add. A
service pointer walks rows 0 to 29, one row a cycle, through a two-cycle
read-modify-write pipeline with a single adder. In the first cycle of a step
it reads the row and takes the row's pending count, which restarts with the
pulses of that cycle. In the second cycle the value and the pending count
are added, saturating for rows 13 to 18, and the sum is written back. When a host read of a counter takes the file's read port, the
service step of that cycle is not made and the pointer holds.

Reading a counter
^^^^^^^^^^^^^^^^^

A counter read executes like any register read, once its address is held
and no read data is waiting. It reads the counter file in that cycle and
completes in the next one, so RVALID rises two cycles after the read
executes, and a counter read accepted in cycle n returns RVALID in cycle n+3
at the earliest. The read returns the row as it stands after the writes of
earlier cycles. A row written in the cycle the read executes returns the
value written. A read does not see the pending counts. Back to back, counter
reads execute at most once every three cycles.

Every read that executes 48 or more cycles after an event includes it. The
bound is set by the fastest case for the reader, back-to-back counter reads,
against an event whose row was stepped in the very cycle its pulse arrived:

* the pulse arrives 1 cycle after the event and misses that step,
* the next step of the row comes 30 service steps later, and with a read
  taking at most one cycle in three, 30 steps take at most 45 cycles,
* the add and the write take 1 more cycle, and a read in the cycle of the
  write returns the written value.

This gives 47 cycles, so the design meets the 48-cycle bound with one cycle
to spare.

A read that executes earlier may or may not include the event. The counter
can therefore trail an interrupt cause of the same event (``STRAY``,
``RING_ERROR`` or ``INTEGRITY``) by up to 48 cycles.

No pending count can overflow. Between two steps of one row at most 45
cycles pass, and the first pass after reset steps row r in cycle r (see
below), so a pending count never collects the events of more than 45 cycles.
The table gives each counter's fastest source and the width of its pending
count, which holds the most events of that source in 45 cycles:

* one event a cycle gives at most 45, under 64 (6 bits),
* two events a cycle give at most 90, under 128 (7 bits),
* a timing event at least every 2 cycles (Least spacing in the time base
  section) gives at most 23, under 32 (5 bits),
* a record accepted at most every 6 cycles (Results, 8 cycles in AP-lite)
  gives at most 8, under 16 (4 bits), for the host's record counters and
  for ``AVG_BURSTS``, whose event is the host's acceptance of a summary,
* a measurement result at most every 16 cycles (result port of the time
  base) gives at most 3, under 4 (2 bits).

A source that broke its stated spacing could overflow its pending count and
lose events from the counter, and a checker asserts that no pending count
overflows.

Counters after reset
^^^^^^^^^^^^^^^^^^^^

Reset clears the pending counts. In the cycles after reset, counted from
cycle 0 as the first cycle with ``rst_n`` high, the service makes its first
pass over rows 0 to 29, one row a cycle in cycles 0 to 29. The pass adds each
pending count to zero instead of to the row's old contents, so it clears the
file as it goes, and its last write comes in cycle 30. Every step of the pass
writes its row, even with nothing pending. A counter read that executes in
cycles 0 to 31 answers zero without reading the file, and the pointer does
not hold for it. Rows 30 and 31 are never written or read. Events from
cycle 0 on wait in the pending counts and are counted from zero, so an event
in the first cycle after reset is counted. An event in cycle k after reset is
therefore included in every read that executes 48 or more cycles after it
and in cycle 32 or later. A reset in the middle of a count loses every count
and every pending event.

Changes from release 1.1
^^^^^^^^^^^^^^^^^^^^^^^^

The counter values and indices are unchanged. Their timing is not:

* Release 1.1 included a record in ``HOST_EXCHANGES``, ``HOST_SUMMARIES``
  and counters 32 to 35 in every read that executed 7 or more cycles after it
  was accepted, and an event in ``HOST_DELIVERED``, ``HOST_RING_ERR`` and
  ``HOST_STRAY`` 3 or more cycles after it. The unit counters stepped one
  cycle after their events. Every counter now has the single 48-cycle bound
  above, and a read in the first 32 cycles after reset answers zero.
* A counter read returns RVALID one cycle later than other registers.
* The ``DROP`` cause is decided when a drop counter is written (see
  Interrupts), not by comparing every drop counter with ``DROP_THRESH`` in
  every cycle.

Interrupts
~~~~~~~~~~

.. list-table:: Interrupt causes in ``IRQ_STATUS`` and ``IRQ_ENABLE``
   :header-rows: 1

   * - Bit
     - Cause
     - Set when
   * - 0
     - ``RECORDS``
     - records are available, coalesced as below
   * - 1
     - ``RING_ERROR``
     - a ring write response is SLVERR or DECERR
   * - 2
     - ``DROP``
     - a drop counter (index 0 to 6) reaches ``DROP_THRESH`` from below
   * - 3
     - ``STRAY``
     - a ring write response arrives with no write outstanding
   * - 4
     - ``SWEEP_DONE``
     - the initialization sweep ends
   * - 5
     - ``RING_IDLE``
     - the last ring burst in flight completes while the ring enable is clear
   * - 6
     - ``INTEGRITY``
     - an exchange record with any cause bit of its integrity field set is
       accepted, for every such record and without coalescing

``irq`` is high while any cause is set and enabled. It follows
``IRQ_STATUS`` and ``IRQ_ENABLE`` without delay, so clearing the cause or the
enable lowers it in the next cycle.

Records are coalesced by count and by time. The host interface counts the
records delivered since ``RECORDS`` was last set. A record is delivered when
its eighth word is in the FIFO (AP-lite) or when its ring write is confirmed
with OKAY (AP-full). ``RECORDS`` is set when the count reaches
``COAL_COUNT``, or when ``COAL_TIME`` cycles have passed since the first
record of the count was delivered. Setting the cause restarts the count and
the timer, whether or not the cause was still set. After you clear
``RECORDS``, read until no record is left, because records already counted
do not set it again.

The drop cause is decided when the counter service writes a drop counter
(rows 0 to 6). With ``DROP_THRESH`` not zero, the write sets the cause when
the old value is below the threshold and the new value is at or above it, or
when the sum wraps past 2^32 and either the old value is below the threshold
or the new value is at or above it, both against the threshold in the cycle
of the write. The cause is set at the end of the cycle after the write, so it
shows in every read of ``IRQ_STATUS`` that executes 49 or more cycles after
the drop. One write sets it at most once, even when it adds
several drops. Writing ``DROP_THRESH`` alone never sets the cause, and
``DROP_THRESH`` 0 turns it off.

Table windows
~~~~~~~~~~~~~

A window access becomes one request on the owning unit's ``swr_win_if``
port. The request carries the operation, the word address inside the
window (the byte offset from the window base divided by four) and the write
data. It stays asserted until the unit acknowledges it, and the unit serves
its own traffic first. The AXI4-Lite response waits for the acknowledgment.
Window writes need all four strobes.

.. list-table::
   :header-rows: 1

   * - Range
     - Window
     - Unit
     - Content
   * - 0x2000 to 0x27FF
     - tone-map codes
     - ingest
     - 512 words, 16 two-bit codes each, layout in the ingest section
   * - 0x3000 to 0x37FF
     - pulse tables
     - refinement
     - 8 maps x 32 words, map m at 0x3000 + 128 x m, layout in the
       refinement section; the unit refuses words from 0x3400
   * - 0x4000 to 0x5FFF
     - session contexts
     - scheduler
     - 8 words per session, session s at 0x4000 + 32 x s, layout in the
       scheduler section
   * - 0x6000 to 0x63FF
     - session actions
     - scheduler
     - write-only, one word per session at 0x6000 + 4 x s, codes in the
       scheduler section

Reads and writes of the first three windows use ``WIN_READ`` and
``WIN_WRITE``. A write to the action window uses ``WIN_ACTION`` with the
address of word 0 of that session's context (8 x s) and the written word as
the data, and a read there is refused. An access to a session at or beyond the build's session
count is refused by the host interface without a request. An error answer
from the unit gives SLVERR.

Results
~~~~~~~

The matcher sends exchange records (``xchg_rec_t``) and, in AP-full, the
averaging unit sends burst summaries (``summary_rec_t``), each 256 bits on a
valid/ready port. The host interface accepts at most one record per cycle,
and alternates between the two ports when both are valid. The order of
acceptance is the order in which you receive records. In AP-full the
ring buffer takes a record one 46-bit word per cycle while the record waits
at its port, and the record is accepted with its sixth word, so the host
interface accepts at most one record every six cycles there. In the cycle an
exchange record is accepted, ``xrec_done_valid`` pulses with the record's
session and token on ``xrec_done_session`` and ``xrec_done_token``. The
averaging unit counts an exchange as ended only on this pulse, so a burst
summary always comes after every exchange record of its burst. In AP-lite
the summary port is never ready.

Result space
^^^^^^^^^^^^

The scheduler reserves result space (``swr_credit_if``) before it starts an
exchange (one record) or an initiator burst (one record per exchange plus
the summary). The host interface keeps

* ``reserved``: increased by ``reserve_count`` on ``reserve_valid``,
  decreased by ``unreserve_count`` on ``unreserve_valid`` and by one for
  every record accepted, never below zero,
* ``held``: records accepted and not yet read by you (AP-lite), or not yet
  confirmed in the ring (AP-full),
* ``capacity``: 32 in AP-lite. In AP-full it is the ring size minus one
  while the ring is enabled and has no error, and zero otherwise.

``space`` is capacity minus ``held`` minus ``reserved`` minus, in AP-full,
the ring occupancy (``RING_WR_INDEX`` minus ``RING_RD_INDEX`` modulo the ring
size). It never goes below zero and saturates at 4095. It is computed from
the state of the current cycle, so a reservation is seen in ``space`` in
the next cycle. The scheduler must never reserve more than the ``space`` of
the cycle in which it reserves. A full FIFO or ring therefore pauses new exchanges, and no
record is ever dropped. A record that has been reserved waits at its port
while the host has no room for it.

AP-lite result FIFO
^^^^^^^^^^^^^^^^^^^

The FIFO holds 32 records of eight words. Word k of a record is bits
[32k+31:32k], so word 0 begins with the record type. A record enters the
FIFO one word per cycle while it waits at its port, and it is accepted with
its eighth word, so the host interface accepts at most one record every
eight cycles in AP-lite.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Fields
   * - 0x0600
     - ``RES_STATUS``
     - RO
     - [15:0] whole records ready to read (the head record counts until
       its eighth word is read), [18:16] next word of the head record
   * - 0x0640 to 0x065C
     - ``RES_DATA``
     - RO
     - the next word of the head record

Each read anywhere in ``RES_DATA`` returns the next word of the head record,
in the order 0 to 7, so you can read one address eight times or the eight
addresses in turn. The eighth read pops the record. A read while no whole
record is ready returns zero (record type ``REC_NONE``) and pops nothing.
The ring registers are not mapped in AP-lite.

AP-full result ring
^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - 0x0600
     - ``RES_STATUS``
     - RO
     - 0
     - [15:0] records accepted and not yet confirmed in the ring
   * - 0x0610
     - ``RING_CTRL``
     - RW
     - 30
     - [0] enable, [7:4] AWCACHE, [10:8] AWPROT
   * - 0x0614
     - ``RING_STATUS``
     - RO, W1C
     - 1
     - [0] idle, [1] error (W1C), [2] running, [9:8] last error response
   * - 0x0618
     - ``RING_BASE_LO``
     - RW
     - 0
     - ring base address [31:0]
   * - 0x061C
     - ``RING_BASE_HI``
     - RW
     - 0
     - ring base address [63:32]
   * - 0x0620
     - ``RING_SIZE``
     - RW
     - 8
     - [4:0] log2 of the number of 32-byte slots, 2 to 16
   * - 0x0624
     - ``RING_WR_INDEX``
     - RW
     - 0
     - [15:0] next slot to be confirmed
   * - 0x0628
     - ``RING_RD_INDEX``
     - RW
     - 0
     - [15:0] next slot you will read

The ring has 2^``RING_SIZE`` slots of 32 bytes and must be aligned to its
own size, because base bits below log2(size) + 5 are ignored. Slot i is at
base + 32 x i. A record is written as one burst of two 16-byte beats, beat
0 carrying record bits [127:0] at the lower address. The ring holds at most
size minus one records, and it is empty when the two indices are equal.

Set the enable to start the writer. It takes records in acceptance order
and keeps up to four bursts in flight. ``RING_WR_INDEX`` moves by one slot
for each OKAY response, and the record stays in the host interface until
then, so when ``RING_WR_INDEX`` passes a slot its data is in memory. After
you have read records, write ``RING_RD_INDEX`` to free their slots. Keep it
between its old value and ``RING_WR_INDEX``.

A SLVERR or DECERR response sets ``RING_STATUS`` error, records the response
in bits [9:8] and sets the ``RING_ERROR`` cause. The writer then starts no
new burst. ``RING_WR_INDEX`` stays at the failed slot, and the failed record
and every record after it stay in the host interface. The responses of
bursts still in flight are taken and do not move ``RING_WR_INDEX``. Once
``RING_STATUS`` shows idle, write one to the error bit and the writer
starts again from the failed record.

To stop the ring in an orderly way, clear the enable. The bursts in flight
complete, ``RING_STATUS`` then shows idle and the ``RING_IDLE`` cause is set.
With no burst in flight the cause is not set, and ``RING_STATUS`` shows idle
at once.
Records that were not yet written stay in the host interface until you set
the enable again. ``RING_STATUS`` running is high while the enable is set
and there is no error.

A write to ``RING_SIZE`` sets both indices to zero, so the ring starts
empty at its new size. A write to ``RING_WR_INDEX`` restarts the writer at
that slot.

These writes are refused with SLVERR: ``RING_BASE_LO``, ``RING_BASE_HI``,
``RING_SIZE`` and ``RING_WR_INDEX`` while the enable is set or the ring is
not idle, ``RING_SIZE`` outside 2 to 16, and clearing the error while the
ring is not idle. A write of one to the error bit with no error set
completes with OKAY and changes nothing. ``RES_DATA`` is not mapped in AP-full.

A write response that arrives with no burst in flight is ignored, counted
in ``HOST_STRAY`` and sets the ``STRAY`` cause.

Reset and the initialization sweep
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

While ``rst_n`` is low, every ready and valid output of the host interface
is low, ``irq`` is low and ``space`` is zero. Reset returns every register to
its reset value, empties the FIFO or the ring buffer and the holding
registers, and clears ``reserved``. Records held at reset are lost, as is
every transfer in progress. The ring enable is clear after reset, so the ring
stays stopped until you set it again. Because AXI needs both ends of a link
reset together, the interconnect and memory behind the ring port must be
reset with the block. A write response that still arrives afterwards is a
stray response.

Registers answer from the first cycle after reset, and all three AXI4-Lite
ready signals are high in that cycle. After reset the scheduler and the
matcher sweep their tables (input ``sweep_busy``). During the sweep,
register accesses complete normally, but a window access waits without a
request to the unit until the sweep ends. ``STATUS`` bit 0 shows the sweep,
and the ``SWEEP_DONE`` cause is set when it ends.

Most configuration registers are reset through a registered copy of
``rst_n``, so they take their reset values one clock edge after the rest of
the block. The registers reset directly are ``CTRL``, ``TB_INCR_INT`` with
the fraction it commits, ``TB_RATE_TRIM``, ``RING_CTRL``, ``RING_SIZE``,
``RING_RD_INDEX``, ``IRQ_STATUS`` and the ring status and write index. After
a reset of a single edge, the delayed registers still drive their old values
to the units in the first cycle after reset. No unit uses them in that cycle,
because they only matter once a measurement, an exchange or a burst is under
way, and a register read cannot execute before the second cycle. The host
interface's counter file is swept after reset instead, as given in
Counters, and an event in the first cycle after reset is still counted from
zero.
