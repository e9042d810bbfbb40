Interface
=========

``cro_tre`` receives two 100GbE packet streams on 512-bit AXI4-Stream ports and forwards every
frame, unchanged, on the pass-through stream of the same port with a flow ID and a reason code.
The payload of every tracked TCP direction leaves on one of two scanner lanes as an in-order byte
stream, with the scanner's saved context or the last delivered bytes at the start of each burst.
Flow records, out-of-order payload and scanner contexts are held in DRAM behind two AXI4 manager
ports. Software configures the block and reads its counters and events through an AXI4-Lite port.
Every port runs on ``clk`` (384 MHz).

This chapter specifies what is visible at the ports and registers. The internal structure is
described in :doc:`design`.

Ports
-----

Port names are flat. Where a group exists once per port or lane, the prefix carries the index
(``s0_rx_tdata``, ``s1_rx_tdata``). All AXI signals follow the AXI4 and AXI4-Stream protocols,
so a valid signal, once asserted, stays asserted with its payload stable until the handshake.

Clock, reset and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~

========  =========  =====  =====================================================================
Port      Direction  Width  Description
========  =========  =====  =====================================================================
clk       in         1      Clock of every port, 384 MHz
rst_n     in         1      Reset, active low, sampled on ``clk``
irq       out        1      Interrupt, level, high while an unmasked interrupt source is set
========  =========  =====  =====================================================================

Ingress (s0_rx, s1_rx)
~~~~~~~~~~~~~~~~~~~~~~

============  =========  =====  =================================================================
Port          Direction  Width  Description
============  =========  =====  =================================================================
s*_rx_tdata   in         512    Frame bytes, byte 0 of the beat in bits 7:0
s*_rx_tkeep   in         64     Byte enables, contiguous from bit 0, all ones except on the last
                                beat of a frame
s*_rx_tlast   in         1      Last beat of a frame
s*_rx_tuser   in         1      MAC error, valid on the last beat only
s*_rx_tvalid  in         1      Beat valid
s*_rx_tready  out        1      Beat accepted
============  =========  =====  =================================================================

A frame is the Ethernet frame from the destination MAC address up to and excluding the FCS. Frames
of 14 to 9,600 bytes are accepted. A frame longer than 9,600 bytes is accepted in full at the port,
dropped, counted under ``REASON_OVERSIZE`` and reported by ``EVENT_OVERSIZE``. It does not appear on
pass-through.

Pass-through (m0_pt, m1_pt)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

============  =========  =====  =================================================================
Port          Direction  Width  Description
============  =========  =====  =================================================================
m*_pt_tdata   out        512    Frame bytes as received
m*_pt_tkeep   out        64     As received
m*_pt_tlast   out        1      As received
m*_pt_tuser   out        40     ``pt_user_t``, the same value on every beat of a frame
m*_pt_tvalid  out        1      Beat valid
m*_pt_tready  in         1      Beat accepted
============  =========  =====  =================================================================

Every frame received on ``s<n>_rx`` leaves on ``m<n>_pt`` with the same bytes and beat boundaries,
apart from oversize frames. Holding ``m<n>_pt_tready`` low stalls the read-out of port n, which in
turn stalls that port's scanner traffic and, once the packet ring is full, its ingress. Holding
``m<n>_scan_tready`` low can in time stall the read-out and the ingress of port n as well, for
frames whose payload is stored as much as for those cut through.

.. list-table:: pt_user_t (40 bits)
   :header-rows: 1
   :widths: 10 15 75

   * - Bits
     - Field
     - Description
   * - 39
     - flow_valid
     - The frame belongs to a tracked flow, and flow_id and dir are valid. Zero for every frame
       whose reason is decided by the parser, for ``REASON_TABLE_FULL``, and for
       ``REASON_NO_FLOW`` when no flow exists.
   * - 38:29
     - flow_id.gen
     - Generation of the flow handle
   * - 28:7
     - flow_id.handle
     - Flow handle
   * - 6
     - dir
     - Direction of the frame within its flow, 0 for the initiator's direction
   * - 5:0
     - reason
     - ``reason_e`` code, see `Reason codes`_

When flow_valid is 0, flow_id and dir are 0.

Scanner lanes (m0_scan, m1_scan)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

==============  =========  =====  ===============================================================
Port            Direction  Width  Description
==============  =========  =====  ===============================================================
m*_scan_tdata   out        512    Stream bytes packed from byte 0
m*_scan_tkeep   out        64     Byte enables, contiguous from bit 0
m*_scan_tlast   out        1      Last beat of a burst
m*_scan_tuser   out        71     ``scan_user_t``
m*_scan_tvalid  out        1      Beat valid
m*_scan_tready  in         1      Beat accepted
==============  =========  =====  ===============================================================

.. list-table:: scan_user_t (71 bits)
   :header-rows: 1
   :widths: 10 15 75

   * - Bits
     - Field
     - Description
   * - 70:61
     - flow_id.gen
     - Generation of the flow handle
   * - 60:39
     - flow_id.handle
     - Flow handle
   * - 38
     - dir
     - Direction
   * - 37:6
     - offset
     - Stream offset of the first byte of the beat (for a context beat, of the first data byte
       that follows it)
   * - 5
     - gap
     - Bytes between the end of the previous data beat of this direction and ``offset`` were not
       delivered
   * - 4:3
     - kind
     - ``beat_kind_e``: 0 data, 1 context, 2 replay
   * - 2
     - fresh
     - Context beat only. The direction has no saved context and tdata is zero.
   * - 1
     - end_of_stream
     - The direction's stream ended at a FIN. Set on the last beat of its final burst.
   * - 0
     - abort
     - The direction's stream ended without a FIN. Set on the last beat of its final burst.

The beat kinds and the rules a scanner model checks are given in `Scanner streams`_.

Context return (s0_ctx, s1_ctx)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=============  =========  =====  ================================================================
Port           Direction  Width  Description
=============  =========  =====  ================================================================
s*_ctx_tdata   in         512    The 64-byte scanner context after a burst
s*_ctx_tkeep   in         64     Ignored, a context is always 64 bytes
s*_ctx_tuser   in         33     ``ctx_user_t``
s*_ctx_tlast   in         1      Always 1, one beat per context
s*_ctx_tvalid  in         1      Context valid
s*_ctx_tready  out        1      Context accepted
=============  =========  =====  ================================================================

.. list-table:: ctx_user_t (33 bits)
   :header-rows: 1
   :widths: 10 15 75

   * - Bits
     - Field
     - Description
   * - 32:23
     - flow_id.gen
     - Generation, as in the burst
   * - 22:1
     - flow_id.handle
     - Handle, as in the burst
   * - 0
     - dir
     - Direction, as in the burst

``s<n>_ctx`` carries the contexts of the bursts sent on ``m<n>_scan``. There is no tkeep, and all
64 bytes are stored.

DRAM (m0_axi, m1_axi)
~~~~~~~~~~~~~~~~~~~~~

Each port is an AXI4 manager with 512-bit data. Signals not listed (lock, cache, prot, qos, region,
user) are not present and the subordinate must take their default values.

================  =========  =====  ================================================================
Port              Direction  Width  Description
================  =========  =====  ================================================================
m*_axi_awid       out        8      Write ID
m*_axi_awaddr     out        40     Byte address, 64-byte aligned
m*_axi_awlen      out        8      Beats minus one, 0 to 3
m*_axi_awsize     out        3      Always 6 (64 bytes)
m*_axi_awburst    out        2      Always 1 (INCR)
m*_axi_awvalid    out        1
m*_axi_awready    in         1
m*_axi_wdata      out        512
m*_axi_wstrb      out        64     Byte strobes, any pattern
m*_axi_wlast      out        1
m*_axi_wvalid     out        1
m*_axi_wready     in         1
m*_axi_bid        in         8
m*_axi_bresp      in         2
m*_axi_bvalid     in         1
m*_axi_bready     out        1      Response accepted
m*_axi_arid       out        8      Read ID
m*_axi_araddr     out        40     Byte address, 64-byte aligned
m*_axi_arlen      out        8      Beats minus one, 0 to 3
m*_axi_arsize     out        3      Always 6
m*_axi_arburst    out        2      Always 1 (INCR)
m*_axi_arvalid    out        1
m*_axi_arready    in         1
m*_axi_rid        in         8
m*_axi_rdata      in         512
m*_axi_rresp      in         2
m*_axi_rlast      in         1
m*_axi_rvalid     in         1
m*_axi_rready     out        1      Read data accepted
================  =========  =====  ================================================================

The use of these ports is specified in `DRAM`_.

Registers (s_csr)
~~~~~~~~~~~~~~~~~

================  =========  =====  ================================================================
Port              Direction  Width  Description
================  =========  =====  ================================================================
s_csr_awaddr      in         16     Byte address, bits 1:0 ignored
s_csr_awprot      in         3      Ignored
s_csr_awvalid     in         1
s_csr_awready     out        1
s_csr_wdata       in         32
s_csr_wstrb       in         4      Byte strobes
s_csr_wvalid      in         1
s_csr_wready      out        1
s_csr_bresp       out        2      OKAY, or SLVERR when the write changed nothing
s_csr_bvalid      out        1
s_csr_bready      in         1
s_csr_araddr      in         16     Byte address, bits 1:0 ignored
s_csr_arprot      in         3      Ignored
s_csr_arvalid     in         1
s_csr_arready     out        1
s_csr_rdata       out        32
s_csr_rresp       out        2      OKAY, or SLVERR for an unmapped address
s_csr_rvalid      out        1
s_csr_rready      in         1
================  =========  =====  ================================================================

Reset and bring-up
------------------

The block has one clock domain, so a reset always resets all of it. ``rst_n`` is sampled on
``clk`` and passes through a two-stage reset synchronizer. While
``rst_n`` is low, in the first cycle in which it is high and in the cycle after that, every ready
and valid output of the block is low, so no port accepts or offers a transfer. These outputs are gated with
``rst_n`` directly, so they fall in the cycle ``rst_n`` falls. The MACs, the scanner and the DRAM
controller must be reset together with the block.

The register port accepts an access from the third cycle in which ``rst_n`` is high. An access
that the manager presents while ``rst_n`` is still low, or in the first two cycles in which it is
high, is held by the manager and accepted from the third.

After reset every register holds its reset value and the ingress ports hold ``tready`` low. Software
brings the block up as follows:

1. Write the size registers, the region bases, the hash keys and the digest key.
2. Write the dynamic registers as needed (they can also be written later).
3. Write ``CTRL.ENABLE`` = 1. The static registers are locked from this write on
   (``STATUS.LOCKED``).
4. The flow table clear sweep runs (``STATUS.CLEARING``). It writes every bucket of the configured
   table to invalid records, so its length is proportional to 2^``TABLE_SIZE``.
5. When the sweep ends, ``STATUS.READY`` and ``INT_STATUS.READY`` are set and both ingress ports
   raise ``tready``. The sweep's last bucket writes can still wait for the DRAM port at that
   point, and the ordering rules of `AXI usage`_ keep every later read of those bytes behind them.

The block pool, the index nodes, the segment arrays and the handles need no clearing, because each
allocator hands out never-used entries in ascending order before it reuses freed ones.

Writing ``CTRL.ENABLE`` = 0 after bring-up pauses ingress. Each port lowers ``tready`` at the next
frame boundary (immediately if no frame is in progress, otherwise after the frame's last beat) and
``STATUS.READY`` falls. Everything already accepted is processed and delivered as usual, and timers
keep running. Writing 1 again raises ``tready`` without a new sweep.

A reset in mid-traffic loses all state. Frames in flight at every port are cut off (a stream may
end without tlast), AXI transactions in flight are abandoned, and contexts not yet returned are
forgotten. DRAM contents are not trusted after a reset. Software configures the block again, the
flow table is cleared again and every allocator starts from its first entry, so nothing written
before the reset is read before it has been written again.

Registers
---------

Registers are 32 bits wide at 4-byte aligned addresses. Reserved bits read as zero and ignore
writes. Byte strobes apply per byte, and a range check sees the value after the strobes are
applied.

=====  ==================================================================================
Type   Meaning
=====  ==================================================================================
RO     Read only. A write changes nothing and is answered SLVERR.
RW     Read and write. Takes effect as described for the register.
RWS    Read and write until ``CTRL.ENABLE`` is first written 1, then locked until reset. A
       write to a locked register changes nothing and is answered SLVERR.
WO     Write only, reads as zero.
RC     Read with a side effect as described for the register. A write is answered SLVERR.
=====  ==================================================================================

A write whose value is outside a field's range changes nothing and is answered SLVERR. A read
or write of an unmapped address is answered SLVERR, and a read returns zero.

The register port handles one read and one write at a time. Once a write's address has been
accepted, ``awready`` stays low until the write's response has been taken, and ``wready`` behaves
in the same way for its data. Once a read's address has been accepted, ``arready`` stays low until
the read data has been taken. The address
and data of a write may arrive in either order. A write is performed when both have been accepted,
and a read when its address has been accepted. If a read and a write are performed in the same
cycle, the write is performed first, so a read of the same address returns the new value.

A dynamic (RW) register takes effect for the operations that start after the write is performed.
An operation already under way when the write is performed uses either the old or the new value,
and which one is free. Each register below states what counts as the start of its operation.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 24 8 14 44

   * - Offset
     - Name
     - Type
     - Reset
     - Description
   * - 0x0000
     - ID
     - RO
     - 0x43520100
     - Identification, see below
   * - 0x0004
     - CTRL
     - RW
     - 0x00000000
     - Enable and midstream pickup
   * - 0x0008
     - STATUS
     - RO
     - 0x00000000
     - Bring-up and pressure status
   * - 0x000C
     - SCAN
     - RW
     - 0x00004000
     - Scanner mode and replay length
   * - 0x0010
     - INT_STATUS
     - RO
     - 0x00000000
     - Interrupt sources
   * - 0x0014
     - INT_MASK
     - RW
     - 0x0000000F
     - Interrupt masks, 1 masks the source
   * - 0x0018
     - INT_CLEAR
     - WO
     - 0x00000000
     - Write 1 to clear a sticky interrupt source
   * - 0x0040
     - TABLE_SIZE
     - RWS
     - 0x0000000A
     - Flow table buckets as log2, bits 4:0, 10 to 20
   * - 0x0044
     - SEG_ARRAYS
     - RWS
     - 0x0000000A
     - Segment arrays as log2, bits 4:0, 4 to 18
   * - 0x0048
     - POOL_BLOCKS
     - RWS
     - 0x00001000
     - Pool blocks, bits 23:0, 256 to 2^23
   * - 0x004C
     - HANDLE_COUNT
     - RWS
     - 0x00001000
     - Flow handles, bits 22:0, 64 to 2^22
   * - 0x0050
     - NODE_COUNT
     - RWS
     - 0x00001000
     - Index nodes, bits 21:0, 64 to 2^21
   * - 0x0080 to 0x00CC
     - <region>_BASE_LO, <region>_BASE_HI
     - RWS
     - 0x00000000
     - Region bases, see below
   * - 0x0100 to 0x0114
     - HASH_KEY1[0..5]
     - RWS
     - 0x00000000
     - Bucket hash key 1, 192 bits
   * - 0x0120 to 0x0134
     - HASH_KEY2[0..5]
     - RWS
     - 0x00000000
     - Bucket hash key 2, 192 bits
   * - 0x0140 to 0x0154
     - INDEX_KEY[0..5]
     - RWS
     - 0x00000000
     - Record cache index key, 192 bits
   * - 0x0160 to 0x018C
     - DIGEST_KEY[0..11]
     - RWS
     - 0x00000000
     - IPv6 address digest key, 384 bits
   * - 0x0200
     - TICK_CYCLES
     - RW
     - 384000
     - Cycles per tick, bits 31:0 (0 and 1 both give a tick every cycle)
   * - 0x0204
     - IDLE_TIMEOUT
     - RW
     - 300000
     - Idle timeout in ticks, bits 22:0, 0 disables it
   * - 0x0208
     - HALF_OPEN_TIMEOUT
     - RW
     - 30000
     - Half-open timeout in ticks, bits 22:0, 0 disables it
   * - 0x020C
     - CLOSE_TIMEOUT
     - RW
     - 10000
     - Close timeout in ticks, bits 22:0, 0 disables it
   * - 0x0210
     - FRAG_TIMEOUT
     - RW
     - 30000
     - Fragment reassembly timeout in ticks, bits 22:0, 0 disables it
   * - 0x0214
     - SWEEP_INTERVAL
     - RW
     - 256
     - Cycles between two background sweep reads, bits 15:0, 0 stops the sweep
   * - 0x0218
     - EMIT_QUANTUM
     - RW
     - 1024
     - Bytes per scanner turn, bits 15:0, 64 to 65,535
   * - 0x021C
     - DIR_QUOTA
     - RW
     - 512
     - Blocks a direction may hold, bits 23:0, 1 to 961
   * - 0x0220
     - LOW_WATERMARK
     - RW
     - 256
     - Free blocks below which pressure flushing starts, bits 23:0
   * - 0x0224
     - HIGH_WATERMARK
     - RW
     - 512
     - Free blocks above which pressure flushing stops, bits 23:0
   * - 0x0300
     - POLICY_DEFAULT
     - RW
     - 0x00000000
     - Bit 0: overlap policy when no prefix matches, 0 first-wins, 1 last-wins
   * - 0x0400 to 0x05FC
     - POLICY[0..15]
     - RW
     - 0x00000000
     - Overlap-policy table, 32 bytes per entry, see below
   * - 0x0600
     - EVENT_POP
     - RC
     - 0x00000000
     - Pops the oldest event into EVENT_SEQ, EVENT_FLOW and EVENT_INFO
   * - 0x0604
     - EVENT_SEQ
     - RO
     - 0x00000000
     - Sequence number of the popped event
   * - 0x0608
     - EVENT_FLOW
     - RO
     - 0x00000000
     - Flow ID of the popped event
   * - 0x060C
     - EVENT_INFO
     - RO
     - 0x00000000
     - Type, direction and detail of the popped event
   * - 0x0610
     - EVENT_COUNT
     - RO
     - 0x00000000
     - Events in the queue, bits 8:0, 0 to 256
   * - 0x0614
     - EVENT_THRESHOLD
     - RW
     - 0x00000000
     - Bits 7:0. ``INT_STATUS.EVENT`` is set while EVENT_COUNT exceeds it.
   * - 0x1000 to 0x11FC
     - STAT[0..63] LO, HI
     - RO
     - 0x00000000
     - 64-bit statistics counters, 8 bytes each, see below

ID and control
~~~~~~~~~~~~~~

======  =======  ======  ===============================================================
Bits    Field    Reset   ID
======  =======  ======  ===============================================================
31:16   MAGIC    0x4352  Constant
15:0    VERSION  0x0100  Register map version, major in bits 15:8 and minor in bits 7:0
======  =======  ======  ===============================================================

=====  ================  =====  ========================================================
Bits   Field             Reset  CTRL
=====  ================  =====  ========================================================
0      ENABLE            0      Opens ingress. The first 1 locks the static registers and
                                starts the clear sweep. 0 pauses ingress.
1      MIDSTREAM         0      Midstream pickup. Takes effect for packets that reach the
                                lookup after the write.
=====  ================  =====  ========================================================

=====  ========  ======================================================================
Bits   Field     STATUS
=====  ========  ======================================================================
0      READY     ``CTRL.ENABLE`` is 1 and the clear sweep has finished, so ingress is
                 open
1      CLEARING  The clear sweep is running
2      LOCKED    The static registers are locked
3      PRESSURE  A free count fell below its low mark and has not yet risen above its
                 high mark (see `Timeouts, limits and scheduling`_)
=====  ========  ======================================================================

=====  =============  =====  =============================================================
Bits   Field          Reset  SCAN
=====  =============  =====  =============================================================
0      MODE           0      0 context mode, 1 replay mode
14:8   REPLAY_LENGTH  64     Replay bytes, 1 to 64
=====  =============  =====  =============================================================

A change of either SCAN field takes effect at each direction's next burst, counted from the cycle
in which the burst's first beat is formed. A burst in progress finishes in the old mode.

Interrupts
~~~~~~~~~~

INT_STATUS, INT_MASK and INT_CLEAR use the same bit positions. ``irq`` is driven by a flop and is
high in the cycle after ``INT_STATUS & ~INT_MASK`` is nonzero. Writing 1 to a bit of INT_CLEAR clears that sticky source.
A source that is set in the same cycle as it is cleared stays set.

=====  ========  ======  ==============================================================
Bits   Field     Kind    Set when
=====  ========  ======  ==============================================================
0      EVENT     level   EVENT_COUNT is greater than EVENT_THRESHOLD. Cleared by popping
                         events, not by INT_CLEAR.
1      OVERFLOW  sticky  An event was lost because the queue was full
2      PRESSURE  sticky  ``STATUS.PRESSURE`` rose
3      READY     sticky  The clear sweep finished
=====  ========  ======  ==============================================================

Sizes
~~~~~

The size registers are static (RWS). A value outside the range is rejected at the write, so the
block cannot be enabled with an invalid size.

=============  ======  =====================  ===============================================
Register       Bits    Range                  Meaning
=============  ======  =====================  ===============================================
TABLE_SIZE     4:0     10 to 20               log2 of the number of flow-table buckets
SEG_ARRAYS     4:0     4 to 18                log2 of the number of segment arrays
POOL_BLOCKS    23:0    256 to 8,388,608       Number of 256-byte pool blocks
HANDLE_COUNT   22:0    64 to 4,194,304        Number of flow handles, so of concurrent flows
NODE_COUNT     21:0    64 to 2,097,152        Number of 256-byte index nodes
=============  ======  =====================  ===============================================

Region bases
~~~~~~~~~~~~

Each region base is a 40-bit byte address in two registers. ``<region>_BASE_LO`` holds address
bits 31:12 in bits 31:12 (bits 11:0 read as zero, so every region is 4 KiB aligned) and
``<region>_BASE_HI`` holds address bits 39:32 in bits 7:0. The regions and their sizes are given in
`DRAM`_. Regions must not overlap. If they do, the contents of DRAM are undefined.

========  ==========================  ==========================
Offset    Register pair               Region
========  ==========================  ==========================
0x0080    FLOW_TABLE_BASE_LO, _HI     Flow table
0x0088    BLOCK_POOL_BASE_LO, _HI     Block pool
0x0090    LINK_TABLE_BASE_LO, _HI     Link table (index nodes)
0x0098    BLOCK_STACK_BASE_LO, _HI    Block free stack
0x00A0    SEG_ARRAY_BASE_LO, _HI      Segment arrays
0x00A8    SEG_STACK_BASE_LO, _HI      Segment-array free stack
0x00B0    HANDLE_STACK_BASE_LO, _HI   Handle free stack
0x00B8    CONTEXT_BASE_LO, _HI        Context slots
0x00C0    FRAG_BASE_LO, _HI           Fragment descriptors
0x00C8    NODE_STACK_BASE_LO, _HI     Index-node free stack
========  ==========================  ==========================

The LO register is at the listed offset and the HI register 4 bytes above it.

Keys
~~~~

The keys are static (RWS). Word k of a key is at the key's offset plus 4k and holds key bits
32k+31 to 32k. The keys are used as described in `Flow key and hashes`_. They reset to zero, which
is a valid but useless key (every flow hashes to buckets 0 and 1), so software must write random
keys.

Timeouts, limits and scheduling
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A tick is ``TICK_CYCLES`` cycles. A new prescaler value is used from the next tick. The four
timeouts count ticks. A timeout takes effect for every expiry check
made after the write, including checks of flows that were last seen before it. The use of the
timeouts is given in `Aging`_.

``SWEEP_INTERVAL`` sets the cycles between two reads of the background sweep. The sweep reads one
flow-table bucket per read, in ascending order, and wraps. A value of 0 stops it. The new interval
applies from the next read. The fragment table is not part of this sweep, because fragment
reassembly times out its own datagrams against ``FRAG_TIMEOUT``.

``EMIT_QUANTUM`` is the number of data bytes a lane grants a direction per turn of its rotation.
It takes effect at the next grant.

``DIR_QUOTA`` is the number of pool blocks one direction may hold for out-of-order data. Its upper
limit of 961 follows from the two-level segment index (31 leaf nodes of 31 blocks each). It takes
effect at the next store of any direction. ``LOW_WATERMARK`` and ``HIGH_WATERMARK`` are compared
with the number of free pool blocks at every allocation and free. Software should keep the low
watermark below the high one. If it does not, each pressure check flushes at most one direction.

Free index nodes and free segment arrays are compared with fixed marks derived from their sizes.
The low mark is 1/16 and the high mark 1/8 of ``NODE_COUNT`` and of 2^``SEG_ARRAYS`` (64 and 128
arrays at the reset value of ``SEG_ARRAYS``). Each of the three counts raises pressure when it
falls below its low mark and releases it when it rises above its high mark, and ``STATUS.PRESSURE``
is set while any count holds it. A direction with buffered data holds one segment array, and each
segment holds a root and at least one leaf node, so depending on the holes per direction the
arrays or the nodes can run out long before the pool. Software sizes ``SEG_ARRAYS`` and
``NODE_COUNT`` against ``POOL_BLOCKS`` with this in mind, and pressure from any of the three starts
flushing before stores are refused.

Overlap-policy table
~~~~~~~~~~~~~~~~~~~~

Entry n occupies 32 bytes at 0x0400 + 32n.

========  =========  =================================================================
Offset    Register   Fields
========  =========  =================================================================
+0x00     PREFIX0    Prefix bits 31:0
+0x04     PREFIX1    Prefix bits 63:32
+0x08     PREFIX2    Prefix bits 95:64
+0x0C     PREFIX3    Prefix bits 127:96
+0x10     CONTROL    See below
+0x14     Reserved   Up to +0x1C, reads as zero
========  =========  =================================================================

=====  ==========  ================================================================
Bits   Field       CONTROL
=====  ==========  ================================================================
7:0    LENGTH      Prefix length, 0 to 32 for IPv4 and 0 to 128 for IPv6
8      LAST_WINS   Policy, 0 first-wins, 1 last-wins
30     IPV6        The entry matches IPv6 destinations, otherwise IPv4
31     VALID       The entry takes part in lookups
=====  ==========  ================================================================

An IPv6 prefix is the address with its first byte on the wire in bits 127:120. An IPv4 prefix is
held in bits 31:0 with its first byte in bits 31:24, and bits 127:32 are ignored. A prefix
matches when its first LENGTH bits equal those of the packet's destination address and the family
agrees, so a length of 0 matches every address of that family. Of the valid matching entries the
longest prefix wins, and between equal lengths the lowest entry index wins. If none matches,
``POLICY_DEFAULT`` applies.

The policy of a packet is looked up once, while the parser handles the packet, so a table write
takes effect for packets whose first beat arrives after the write. A packet already in the parser
uses the old or the new table. To change an entry, software clears VALID, writes the prefix and
then writes CONTROL with VALID set, because a lookup may otherwise see a partly written entry.

Event queue
~~~~~~~~~~~

The event queue holds 256 events. Reading EVENT_POP removes the oldest event and copies it into
EVENT_SEQ, EVENT_FLOW and EVENT_INFO, where it stays until the next read of EVENT_POP. The read
returns bit 31 set and, in bits 8:0, the events left in the queue. When the queue is empty the read
returns zero and EVENT_SEQ, EVENT_FLOW and EVENT_INFO are set to zero.

========  =======  ======  ==========================================================
Register  Bits     Field   Meaning
========  =======  ======  ==========================================================
POP       31       VALID   An event was popped
POP       8:0      COUNT   Events left after the pop
SEQ       31:0     SEQ     ``event_t.seq``
FLOW      31:22    GEN     ``event_t.flow_id.gen``
FLOW      21:0     HANDLE  ``event_t.flow_id.handle``
INFO      31:27    KIND    ``event_t.kind`` (``event_e``)
INFO      26       DIR     ``event_t.dir``
INFO      25:0     DETAIL  ``event_t.detail``
========  =======  ======  ==========================================================

Events raised in the same cycle enter the queue in an order that is free. An event that finds the
queue full is lost, counted in ``STAT_EVENT_OVERFLOWS`` and sets ``INT_STATUS.OVERFLOW``. A push
in the same cycle as a pop from a full queue is not lost. The event types and their detail fields
are given in `Events`_.

Statistics counters
~~~~~~~~~~~~~~~~~~~

Counter i has its low word at 0x1000 + 8i and its high word at 0x1004 + 8i. A read of any low word
returns bits 31:0 and copies bits 63:32 of the same counter into one shadow register. A read of any
high word returns the shadow register, so software reads the low word first. A read includes
the increments presented up to two cycles before the cycle in which the read is performed. Counters
wrap at 2^64 and are cleared only by reset. Indices 19, 30, 31 and 55 to 60 are unmapped. The gauges
(marked G) read a current level instead of a count, and a read of a gauge's low word loads zero
into the shadow register.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Index
     - Name
     - Counts
   * - 0 to 18
     - STAT_REASON_<reason>
     - Frames leaving on either pass-through port with that reason code (index equals the code),
       oversize frames under ``REASON_OVERSIZE``, and reassembled datagrams by the reason the lookup
       gave them
   * - 20
     - STAT_FRAG_FRAGMENTS
     - Fragments taken by fragment reassembly
   * - 21
     - STAT_FRAG_DATAGRAMS
     - Reassembled datagrams offered to the lookup
   * - 22
     - STAT_FRAG_OVERLAPS
     - Fragments dropped for overlapping received bytes
   * - 23
     - STAT_FRAG_TINY
     - Tiny first fragments dropped
   * - 24
     - STAT_FRAG_OVERSIZE
     - Fragments that ended beyond 9,216 bytes
   * - 25
     - STAT_FRAG_TIMEOUTS
     - Datagrams discarded by the fragment timeout
   * - 26
     - STAT_FRAG_TABLE_FULL
     - Fragments refused for want of a datagram descriptor
   * - 27
     - STAT_FRAG_POOL_EMPTY
     - Fragments and datagrams refused blocks or leaf nodes by the pool
   * - 28
     - STAT_FRAG_SECOND_LAST
     - Fragments dropped for a second or inconsistent end
   * - 29
     - STAT_FRAG_MALFORMED
     - Fragments dropped for an empty payload or a length that is not a multiple of 8
   * - 32, 33
     - STAT_RX_PACKETS0, 1
     - Frames received on port 0, 1, oversize and MAC-error frames included
   * - 34, 35
     - STAT_RX_BYTES0, 1
     - Bytes received on port 0, 1 (bytes with tkeep set)
   * - 36, 37
     - STAT_CUT_BYTES0, 1
     - Payload bytes delivered by cut-through on lane 0, 1
   * - 38, 39
     - STAT_DELIVERED_BYTES0, 1
     - Bytes in data beats on lane 0, 1, cut-through and drained together
   * - 40
     - STAT_FCACHE_HITS
     - Lookups that found their record in the record cache. Only the lookups of packets and
       reassembled datagrams count here and in STAT_FCACHE_MISSES, never drain-done reports,
       probes or flushes.
   * - 41
     - STAT_FCACHE_MISSES
     - Lookups that started or joined a record fetch
   * - 42
     - STAT_STASH_OCCUPANCY (G)
     - Records in the 64-entry stash
   * - 43
     - STAT_FLOWS_CREATED
     - Flows created
   * - 44
     - STAT_FLOWS_DELETED
     - Flows deleted, their handle returned
   * - 45, 46
     - STAT_BACKPRESSURE0, 1
     - Cycles with ``s<n>_rx_tvalid`` high and ``s<n>_rx_tready`` low while ``STATUS.READY`` is 1
   * - 47
     - STAT_EVENT_OVERFLOWS
     - Events lost to a full queue
   * - 48
     - STAT_FREE_BLOCKS (G)
     - Free pool blocks
   * - 49
     - STAT_FREE_NODES (G)
     - Free index nodes
   * - 50
     - STAT_FREE_SEG_ARRAYS (G)
     - Free segment arrays
   * - 51, 52
     - STAT_GAP_BYTES0, 1
     - Bytes skipped by gap markers on lane 0, 1, without the bytes of a marker kept by the
       flow record (see `Buffering and overlaps`_). A marker's bytes are added at up to 65,535 a
       cycle, so a gap of n bytes is counted in full within n / 65,535 + 2 cycles of its marker.
   * - 53, 54
     - STAT_AXI_ERRORS0, 1
     - SLVERR or DECERR responses on AXI port 0, 1
   * - 61
     - STAT_SWEEP_BUCKETS
     - Flow-table buckets read by the background sweep
   * - 62
     - STAT_AGE_PROBES
     - Probes sent by the background sweep for records that looked expired in DRAM
   * - 63
     - STAT_PRESSURE_FLUSHES
     - Directions sent to be flushed under pool pressure

At every point where no traffic is in flight, the free gauges equal their size registers minus the
blocks, nodes and arrays held by buffered data and incomplete datagrams. After all flows have been
deleted they equal the size registers.

Flow key and hashes
-------------------

Both directions of a connection map to one flow key, ``flow_key_t`` (161 bits). The endpoint with
the lower (address, port) pair, compared as unsigned numbers with the address first, is endpoint
a. If both endpoints are equal, the source is endpoint a. An IPv6 packet whose routing header has
segments left and a known final destination (check 10 of the parser) takes that final destination
as its destination address, in the key and in the overlap-policy lookup alike.

=======  =========  ======================================================================
Bits     Field      Value
=======  =========  ======================================================================
160      is_ipv6    1 for IPv6
159:32   addr_pair  IPv4: zero in bits 159:96, address a in 95:64, address b in 63:32.
                    IPv6: the digest of address a followed by address b.
31:16    port_a     TCP port of endpoint a
15:0     port_b     TCP port of endpoint b
=======  =========  ======================================================================

The hashes are Toeplitz hashes. For a key K of k bits and an input x of n bits, both taken from
their most significant bit, the m-bit hash is the XOR, over every input bit i (i = 0 for the most
significant) that is 1, of key bits k-1-i down to k-m-i taken as an m-bit value with bit k-1-i
as its most significant bit. The keys and inputs are:

=================  ===============  =====================  ======  =====================
Hash               Key              Input                  Output  Use
=================  ===============  =====================  ======  =====================
IPv6 digest        DIGEST_KEY, 384  address a, address b   128     addr_pair of IPv6
                                    (256 bits)
Bucket hash 1      HASH_KEY1, 192   flow key (161 bits)    32      bits TABLE_SIZE-1:0
Bucket hash 2      HASH_KEY2, 192   flow key               32      bits TABLE_SIZE-1:0
Record cache set   INDEX_KEY, 192   flow key               32      bits 10:0
=================  ===============  =====================  ======  =====================

When the two buckets are equal, bucket 2 is bucket 1 with bit 0 inverted. A flow's record is held
in one of the four ways of either bucket, or in the 64-entry stash. A test that needs two flows in
one bucket chooses keys whose hash 1 or hash 2 agree.

The flow ID is {generation, handle}. Handles are handed out from 0 upward and then reused from a
free stack, and a reused handle has its generation incremented modulo 1,024. Which handle a new
flow receives is not specified further, so a testbench learns flow IDs from the output.

Packet handling
---------------

Parsing
~~~~~~~

A frame is checked in the order below, and the first check that fails gives its reason code. A
frame that passes every check is a TCP segment and enters the lookup, unless it is a fragment.

1. The frame length, at most 9,600 bytes (``REASON_OVERSIZE``, frame dropped whatever its MAC
   error bit).
2. The MAC error bit on the last beat (``REASON_MAC_ERROR``).
3. The Ethernet header, with up to two VLAN tags of type 0x8100 or 0x88A8 in any combination. A
   frame shorter than its Ethernet header is ``REASON_MALFORMED``. An ethertype other than 0x0800
   or 0x86DD after at most two tags is ``REASON_NON_TCP``, so a third tag gives that code too.
4. The IP header. A wrong version, an IPv4 header length below 5 words, or an IP length that is
   shorter than the header or longer than the frame is ``REASON_MALFORMED``. An IPv6 payload
   length of zero (jumbogram) is ``REASON_UNSUPPORTED``. IPv4 options are skipped unread.
5. The IPv4 header checksum (``REASON_IP_CHECKSUM``).
6. The IPv6 extension headers. Hop-by-hop, routing, destination options and fragment headers
   are skipped. ESP (50), AH (51), mobility (135), HIP (139), shim6 (140), the experimental
   values 253 and 254, and a chain of more than eight extension headers are
   ``REASON_UNSUPPORTED``, and a header that runs past the IP payload is ``REASON_MALFORMED``.
7. The upper-layer protocol, which must be TCP (``REASON_NON_TCP``). This includes fragments of
   non-TCP datagrams.
8. Fragmentation (``REASON_FRAGMENT``). An IPv4 packet is a fragment when MF is set or its offset
   is nonzero, and an IPv6 packet when its fragment header has a nonzero offset or M flag. An IPv6
   fragment header with offset 0 and M clear is an atomic fragment, and the packet is handled as
   unfragmented. A first fragment is ``REASON_FRAGMENT`` even when its TCP header is malformed.
   Its descriptor then carries the TCP fields that were read before the fault (all zero when the
   data offset is bad, the options zero when an option is bad).
9. The TCP header. A data offset below 5, a header that runs past the IP payload, or an option
   whose length is below 2 or runs past the header is ``REASON_MALFORMED``. The whole header
   chain, TCP options included, must end within the first 256 bytes of the frame (the parse
   window), and a chain that runs past it is ``REASON_MALFORMED``.
10. An IPv6 routing header with segments left whose final destination is unknown
    (``REASON_SEGMENTS_LEFT``). The final destination is known for type 0 and for the segment
    routing header (type 4) when the header holds at least one address, and unknown for every
    other type. When a chain holds more than one routing header, the last one decides.
11. The TCP checksum over the pseudo-header and segment (``REASON_TCP_CHECKSUM``). When a routing
    header has segments left, the pseudo-header takes its final destination (RFC 8200, section
    8.1). That is the last complete address of a type 0 header, taken from the header length
    (byte 16n - 8 of the header for a header length of 2n or 2n + 1), and Segment List[0] of a
    segment routing header (byte 8, RFC 8754). Otherwise it takes the destination address of
    the fixed header.

The payload is the bytes between the end of the TCP header and the end of the IP packet, so
Ethernet padding is never payload. The parser reads the window-scale option (kind 3) and the
timestamp option (kind 8). A window scale above 14 is taken as 14.

Reason codes
~~~~~~~~~~~~

Codes 1 to 7, 12 and 18 are decided by the parser and the frame does not enter the lookup. Every
other code is decided by the lookup.

.. list-table::
   :header-rows: 1
   :widths: 6 24 10 60

   * - Code
     - Name
     - flow_valid
     - Applies when
   * - 0
     - REASON_NONE
     - 1
     - The packet was handled by its flow. Its payload, if any, was delivered, stored, or held
       behind a drain.
   * - 1
     - REASON_NON_TCP
     - 0
     - Not IPv4 or IPv6, or not TCP
   * - 2
     - REASON_MAC_ERROR
     - 0
     - The MAC marked the frame bad
   * - 3
     - REASON_IP_CHECKSUM
     - 0
     - The IPv4 header checksum is wrong
   * - 4
     - REASON_TCP_CHECKSUM
     - 0
     - The TCP checksum is wrong. For a reassembled datagram the datagram is discarded and only
       counted.
   * - 5
     - REASON_MALFORMED
     - 0
     - A header is inconsistent with its lengths or with the frame
   * - 6
     - REASON_UNSUPPORTED
     - 0
     - A header the block does not parse (ESP, AH, mobility and unknown IPv6 extension headers,
       jumbogram)
   * - 7
     - REASON_FRAGMENT
     - 0
     - A TCP fragment. It was passed to fragment reassembly.
   * - 8
     - REASON_NO_FLOW
     - 0 or 1
     - The packet does not create a flow and finds none, or its direction has no initial sequence
       number and midstream pickup is off (flow_valid 1 in that case). Nothing is delivered.
   * - 9
     - REASON_TABLE_FULL
     - 0
     - The packet would create a flow, but the stash is full or no handle is free
   * - 10
     - REASON_OUT_OF_WINDOW
     - 1
     - The packet's last byte lies beyond the right edge of the window or reaches a FIN of its
       direction, or its FIN lies before bytes buffered for its direction, or a SYN arrives on an
       established direction, or a RST lies outside the window
   * - 11
     - REASON_PAWS
     - 1
     - The timestamp is older than the direction's most recent one
   * - 12
     - REASON_OVERSIZE
     - 0
     - The frame is longer than 9,600 bytes. Counted only, because the frame is dropped.
   * - 13
     - REASON_FLOW_RESET
     - 1
     - The flow was reset by a valid RST, or both its directions are closed, it has not been
       deleted yet, and the packet is not an initial SYN
   * - 14
     - REASON_OLD_DATA
     - 1
     - Every payload byte lies before the in-order point
   * - 15
     - REASON_NO_BUFFER
     - 1
     - Payload that had to be stored was not, for lack of a block, an index node or a segment
       array, or because it would open a ninth hole
   * - 16
     - REASON_OTHER_LANE
     - 1
     - Handled as for code 0, but the packet arrived on the port that is not its direction's lane,
       so its payload was stored and drained rather than cut through. Given only to a packet whose
       new payload, or whose FIN without payload, starts at the in-order point, also while a drain
       of the direction is queued or running. A control packet, payload after the in-order point
       and a reassembled datagram on that port get code 0.
   * - 17
     - REASON_RST_INEXACT
     - 1
     - An in-window RST whose sequence number is not exactly the next expected one. Nothing
       changes.
   * - 18
     - REASON_SEGMENTS_LEFT
     - 0
     - An IPv6 routing header of a type other than 0 and 4, or without an address, has segments
       left, so the final destination for the TCP checksum is unknown

A packet that qualifies for several lookup codes gets the first one that applies in this order:
TABLE_FULL, NO_FLOW (unknown key), FLOW_RESET, NO_FLOW (direction without state), RST_INEXACT or
OUT_OF_WINDOW for a RST, PAWS, OUT_OF_WINDOW, OLD_DATA, NO_BUFFER, OTHER_LANE. A RST is judged by
its sequence number before PAWS, so a valid RST is never refused for its timestamp.

Connection tracking
~~~~~~~~~~~~~~~~~~~

An initial SYN (SYN set, ACK clear) for an unknown key creates a flow, and its sender's direction
is direction 0. With ``CTRL.MIDSTREAM`` set, any other packet for an unknown key also creates a
flow (midstream pickup), and its sender's direction is direction 0. A SYN+ACK that creates a flow
this way gets ``REASON_OUT_OF_WINDOW`` and ``EVENT_OUT_OF_WINDOW``, and its direction is picked up
by its next packet. Any other packet for an unknown key gets ``REASON_NO_FLOW``. A flow whose record has expired is deleted when the packet
finds it and then counts as unknown. A packet of a flow that was reset by a valid RST, or whose two
directions have both ended at a FIN, gets ``REASON_FLOW_RESET`` and changes nothing, except an
initial SYN, which deletes the old flow and creates a new one with a new flow ID in the same
operation.

Each direction records its initial sequence number (ISN) from its SYN and expects ISN + 1 next. A
direction is established when the peer acknowledges its SYN with an ACK number from ISN + 1 up to
the direction's in-order point (RFC 9293, 3.10.7.3), so a SYN that carries data (RFC 7413) can be
acknowledged past ISN + 1. While the direction is in its handshake, a retransmitted SYN with the
same sequence number changes nothing. Once the direction is established such a SYN gets
``REASON_OUT_OF_WINDOW``, as does any other SYN on an established flow. The stream offset of the
byte with sequence number s is (s - ISN - 1) mod 2^32, so the first byte after the SYN has offset
0. A direction of a picked-up flow that has no state yet is picked up by its first packet, whose
sequence number becomes the in-order point and offset 0. In a flow that was created by a SYN, a
direction without state that sends a non-SYN packet gets ``REASON_NO_FLOW`` (flow_valid 1) and
nothing changes.

The window scale of a direction is the value in its SYN (at most 14) when both SYNs carried the
option, and 0 otherwise. Timestamps are used by a direction when both SYNs carried the option, and
by a picked-up direction when its first packet carried one. Both are settled by the second SYN of
the connection, which is the SYN+ACK or, in a simultaneous open, the peer's SYN. A picked-up
direction's scale is unknown. Every packet with ACK set, and a valid RST, updates its direction's
advertised window field. The payload of direction d is checked against the window W of the other
direction. W is 65,535 x 2^14 when that direction has no state. Otherwise W is its latest window
field as it stands when the field came from a SYN or SYN+ACK, which is never scaled (RFC 7323,
2.2), 65,535 x 2^14 when its scale is unknown, and the field shifted by its scale in every other
case.

With n the in-order point of direction d, a packet with sequence number s and payload length L
(a FIN counts as one more sequence number after the payload) is classed with 32-bit serial
arithmetic, in this order:

* control, when L is 0 and there is no FIN: used only for its flags, ACK and window
* in order, when s equals n
* partly old, when s is before n and s + L is after n: the first n - s bytes are trimmed and the
  rest is handled as in order
* old, when s + L is at or before n (``REASON_OLD_DATA``)
* out of order, when s is after n and (s + L - n) mod 2^32 is at most W
* outside the window otherwise (``REASON_OUT_OF_WINDOW``, ``EVENT_OUT_OF_WINDOW``), not stored

A direction using timestamps checks every packet that carries the option: when its TSval is older
than the direction's most recent TSval by 32-bit serial comparison, the packet gets ``REASON_PAWS``
and ``EVENT_PAWS``. Only its window field and the handshake step of its ACK are taken (a RST is
never checked). An in-order or
partly old packet that passes sets the most recent TSval.

A RST is valid when its sequence number equals the in-order point of its direction. A valid RST
raises ``EVENT_RST_VALID``, flushes the buffered data of both directions with gap markers, ends
both streams with abort and marks the flow reset. A direction whose flush reaches a FIN held at the
end of its buffered bytes ends there with end_of_stream instead of abort. A RST whose sequence number lies after the
in-order point and within W gets ``REASON_RST_INEXACT`` and ``EVENT_RST_INEXACT`` and changes
nothing, and any other RST gets ``REASON_OUT_OF_WINDOW`` and ``EVENT_OUT_OF_WINDOW``.

A FIN ends its direction. When the FIN is reached in order the stream ends with end_of_stream and
the direction is closed. A FIN that arrives out of order is held with the buffered data until the
in-order point reaches it. A flow is closed when both directions have ended at their FIN. Once a
direction has reached or holds a FIN at sequence number f, a packet with payload or FIN whose
s + L lies after f (a byte at f or later, or a later FIN) gets ``REASON_OUT_OF_WINDOW`` and
``EVENT_OUT_OF_WINDOW``, and nothing of it is stored or delivered. A FIN retransmitted at f, with
or without bytes before it, is not refused for this reason. In the same way, a packet whose FIN
lies at f while its direction holds buffered bytes at f or later, or a FIN after f, is refused in
whole, in order or not and with or without payload, because the stream would otherwise end
before bytes that were accepted.

Buffering and overlaps
~~~~~~~~~~~~~~~~~~~~~~

In-order payload is cut through to the direction's lane when the direction has no drain queued or
running and the packet arrived on the lane's port. Otherwise it is stored and delivered by a drain
behind the data already queued. Out-of-order payload is stored in the direction's segment array,
which holds up to eight segments. The segments stay sorted, disjoint and non-adjacent, so a packet
that touches a segment extends it and one that touches two merges them. The one exception is the
segment that ends at the in-order point when a store could take it past 1,023 blocks or 262,143
bytes. That segment is closed, and the packet's bytes start a new segment at the in-order point
behind it, which is delivered after it without a gap. A segment may therefore start where another
ends only if it starts at or before the in-order point. A packet that would make a
ninth segment is not stored (``REASON_NO_BUFFER``, ``EVENT_NINTH_HOLE``). The array holds nine
segments in all, counting those at or before the in-order point, so a direction whose drains cannot
start holds at most about 9 x 1,023 blocks of in-order bytes. Its next in-order packet that needs
a segment is refused in the same way, and its bytes are skipped with a gap marker. When in-order payload
reaches the first segment, the first segment becomes deliverable and is drained after the packet.

Stored bytes are held in 256-byte pool blocks. A new segment starts at the beginning of a block,
bytes appended to a segment continue in the free space of its last block, and bytes prepended to
a segment are placed so that they end at a block boundary. Bytes that fill the hole between two
segments are appended to the first of them. A direction's block count is the number of blocks
holding its buffered or queued bytes. The quota limits only the blocks of segments that start after
the in-order point, because queued and flushed bytes are bounded by the pressure flush. A packet
that starts at or before the in-order point adds no such blocks and is never held to the quota.

Where a packet overlaps bytes already buffered, the overlapped bytes are compared and any
difference raises ``EVENT_RETRANS_DIFFER``. The packet's policy then decides. Under first-wins
the buffered bytes are kept and only the packet's new bytes are stored. Under last-wins the
packet's bytes replace the buffered ones in place. This holds whatever the depth of the overlapped
bytes in the segment. A reassembled datagram that overlaps buffered bytes is resolved in the same
way. Bytes before the in-order point are trimmed without a compare.

When a store would raise those blocks above ``DIR_QUOTA``, the direction is flushed
first (``EVENT_QUOTA_FLUSH``). Its segments are delivered in order with a gap marker over each hole,
its in-order point moves to the end of the last segment, and the packet is then handled against the
new in-order point. Bytes of the packet before that point are trimmed without a compare, and the
rest is stored. While ``STATUS.PRESSURE`` is set (free pool blocks, index nodes or segment
arrays below their low mark, see `Timeouts, limits and scheduling`_), directions holding buffered
data are flushed in the same way (``EVENT_PRESSURE_FLUSH``), largest first as far as the block
tracks them, until each count that fell has risen above its high mark. Which directions are chosen
is free. A flush chosen for a flow that has since been deleted changes nothing, also when a newer
flow holds its key, so the newer flow is flushed only when it is chosen itself. A flush and a
packet of the same direction are processed in a free order, and the packet is then classed
against the in-order point that the first of them left.

A store that cannot obtain every block, index node or segment array it needs stores none of the
packet's payload (``REASON_NO_BUFFER``). Out-of-order bytes lost this way leave their hole, which a
later flush marks as a gap. In-order bytes lost this way are skipped, so the in-order point moves
past them and the next delivered byte carries a gap marker. When skipped bytes reach the first
segment, that segment becomes deliverable as if they had been stored, so the in-order point moves
to its end. A FIN on such a packet is kept: the in-order point moves past it too, and the stream
ends with end_of_stream where its delivered bytes end, after the last buffered segment, or at once
when nothing is left to deliver. ``EVENT_POOL_EMPTY`` and ``EVENT_SEG_ARRAYS_EMPTY`` are raised
once each time the resource runs out, not for every refused store. The pool, the index nodes and
the segment arrays count separately, and a resource runs out again only after a store has obtained
some of it since its last event.

A direction without a segment array has nowhere in cro_seg to keep such a gap, so its flow record
keeps it. The marker is owed when the in-order point of a direction without an array moves past
bytes that are neither delivered nor buffered, and when a direction's array has nothing left to
deliver but the marker. Such an array is returned by the next packet or flush of the direction,
whose result hands the marker to the record. The marker is held in bit 0 of the direction's
``seg_ptr``, which has no other use while ``seg_valid`` is clear, because the record has a single
spare bit and two directions. The next in-order payload that dispatch cuts through for the
direction carries the marker on its first data beat, and the same record write clears it. When the
next payload is stored instead, the marker goes to cro_seg with the store, and the first drain of
the new array starts with it, as after a gap behind a running drain. The length of such a gap is
not kept, so ``STAT_GAP_BYTES`` counts none of its bytes, whether the marker is delivered on a
cut-through or on a drain. A drain that starts with the marker counts only the bytes from the
in-order point at which its array took the marker to the drain's start.

Fragments
~~~~~~~~~

Every fragment is passed through with ``REASON_FRAGMENT`` and is held for reassembly. Fragments
belong to one datagram when their addresses, identification and (IPv4) protocol agree. Up to 4,096
datagrams are reassembled at once. A fragment that starts a new datagram when 4,096 are open is
dropped (``EVENT_FRAG_TABLE_FULL``). The following fragments are dropped with an event while the
rest of their datagram is kept:

* a fragment that overlaps bytes already received for its datagram, an exact duplicate included
  (``EVENT_FRAG_OVERLAP``),
* a first fragment (offset 0) whose payload is shorter than the TCP header it announces, or than
  20 bytes (``EVENT_FRAG_TINY``).

* a second last fragment (MF clear) that does not overlap, a fragment that ends beyond the end
  given by the last fragment, and a last fragment that ends before bytes already received
  (``EVENT_FRAG_OVERLAP``, counted in ``STAT_FRAG_SECOND_LAST``),
* a fragment whose blocks the pool refuses. A fragment that would open a datagram then opens
  none. The pool raises ``EVENT_POOL_EMPTY`` once per run-out.

A fragment with no payload, or with MF set and a payload length that is not a multiple of 8, is
dropped and counted without an event. A first fragment whose TCP header the parser could not
read counts as tiny. A fragment that would make the datagram longer than 9,216 bytes of IP
payload discards the whole datagram (``EVENT_FRAG_OVERSIZE``). A datagram that is not complete
within ``FRAG_TIMEOUT`` ticks of its first fragment is discarded (``EVENT_FRAG_TIMEOUT``) by the
fragment table's own sweep, not by the flow-table sweep. The fragment sweep visits one table
position after every fragment and runs on while no fragment waits. A datagram is discarded no
earlier than ``FRAG_TIMEOUT`` ticks after its first fragment and no later than one tick and one
pass of the fragment sweep after that (:doc:`frag`). A fragment whose datagram is found by its tag
signature but whose exact key differs is dropped with ``EVENT_FRAG_TABLE_FULL``. A complete datagram has its TCP checksum checked and then
enters the lookup as one TCP segment that arrived on the port of its completing fragment. A
datagram that fails the check is discarded and counted under ``REASON_TCP_CHECKSUM``. A datagram
whose leaf nodes the pool refuses is discarded and counted in ``STAT_FRAG_POOL_EMPTY``. A datagram
has no pass-through frame of its own. Its payload is always stored and drained, never cut
through. The checks, their order and the descriptor are given in :doc:`frag`.

Aging
~~~~~

A packet sets its flow's last-seen time to the current tick when it is classed (control, in order,
partly old or out of order). Packets that are old, outside the window, refused for a FIN of their
direction (see `Connection tracking`_), fail PAWS or belong to a reset or closed flow do not
refresh it, so such traffic cannot keep a flow alive. A flow expires
when more ticks than its timeout have passed since it was last seen, counted modulo 2^24. The
close timeout applies to reset flows and flows with both directions closed, the half-open timeout
to flows with no direction established or picked up, and the idle timeout to all others. An expired
flow is deleted when it is next accessed or when the background sweep reaches it, so deletion
happens no earlier than the timeout and, with the sweep running, no later than the timeout plus one
tick plus one sweep of the table (2^TABLE_SIZE x SWEEP_INTERVAL cycles) plus 1,000 cycles.

The sweep reads each bucket from DRAM and, for every valid record whose DRAM copy was last seen
more ticks ago than the shortest nonzero timeout, sends a probe with the record's key and flow ID
through the lookup pipeline. The DRAM copy may be older than the cached record and in another
state, and it is never seen later, so no expired flow is missed. The pipeline deletes the flow only
when the record it holds is expired. A copy last seen 2^24 ticks or more ago looks younger by
2^24 ticks, so a flow that stays in the record cache that long can be deleted up to the shortest
timeout later than stated above. A sweep of the table takes 2^TABLE_SIZE x SWEEP_INTERVAL cycles
only while the sweep can keep up (eight bucket reads in flight, so about 15 cycles per bucket at a
120-cycle DRAM latency) and while the probe slot takes its probes. Records in the stash are not in DRAM, so the
deadline does not hold for them and they are deleted on access.

Deleting a flow flushes each direction's buffered data with gap markers and ends each stream that
has not ended with abort, or with end_of_stream where the flush reaches a FIN held at the end of
the buffered bytes. It frees the flow's blocks, nodes and segment arrays once any drain has
finished, and then returns the handle.

Scanner streams
---------------

Each direction is bound to one lane for its lifetime, the lane with the index of the port on which
its first payload-carrying packet arrived. A packet refused for a FIN that the direction holds out
of order does not count. All its bursts use that lane. A direction that never
carries payload has no bursts, even when it sends a FIN or RST.

A burst is a run of beats ending with tlast, all of one direction. While the next data of its
direction is ready, a burst continues. When another source of the lane (the cut-through queue or a
drain slot) is waiting, the burst ends at the end of the packet (cut-through) or beat (drain) in
which it reaches ``EMIT_QUANTUM`` data bytes. Its beats are:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Kind
     - Content
   * - CONTEXT (1)
     - Context mode only, always the first beat. tkeep is all ones. tdata is the context returned
       for the direction's previous context-mode burst, or zero with fresh set when there is none
       (first burst of the direction, or first burst after a change of SCAN.MODE). offset is that
       of the first data byte that follows.
   * - REPLAY (2)
     - Replay mode only, the first beat when present. It carries the last r bytes delivered on the
       direction, where r is the smaller of ``SCAN.REPLAY_LENGTH`` and the bytes delivered in replay
       mode since the stream start, the last gap or the last change of SCAN.MODE, also when the
       direction had no burst in the other mode. offset is that of the first replay byte. The beat
       is left out when r is 0.
   * - DATA (0)
     - Stream bytes, 1 to 64 per beat, packed from byte 0. The last beat of a direction's final
       burst may carry no bytes (tkeep zero) when it only ends the stream.

A scanner model checks the following rules:

1. Every beat of a burst has the same flow_id and dir, and a burst in context mode starts with
   exactly one context beat. A burst has at least one data beat.
2. The data beats of a direction are delivered in order. The offset of each data beat equals the
   end of the previous data beat of the direction, or, when gap is set, lies after it, and the bytes
   in between are not delivered. The first data beat of a direction has offset 0 unless gap is set.
   Only data beats carry gap.
3. Every delivered byte equals the byte of the stream at its offset, taking the overlap policy
   into account, and each offset is delivered at most once.
4. The last beat of a direction's final burst has either end_of_stream or abort set, and tlast.
   end_of_stream is set only when the stream ends at a FIN. Its end offset is the FIN's offset, or
   the end of the delivered bytes when in-order bytes before the FIN were refused a block (see
   `Buffering and overlaps`_).
   Nothing of the direction follows.
5. For every burst that begins with a context beat, the scanner returns one context on the lane's
   ``s<n>_ctx`` with the burst's flow_id and dir. It returns the contexts of a lane in the order of
   the lane's bursts, and must not wait for later beats on ``m<n>_scan`` before returning one.
6. The context beat of a direction's burst carries the context returned for that direction's
   previous context-mode burst.
7. A change of SCAN.MODE or SCAN.REPLAY_LENGTH applies from each direction's next burst.

A valid RST, and the deletion of a flow, end every stream of the flow that has begun and not
ended with abort, also when none of its bytes is buffered. A stream has begun once a packet of its
direction was cut through or stored. With nothing buffered, the abort comes on an empty data beat
(tkeep zero) whose offset is the end of the bytes delivered on the direction, so it carries no gap.

The block matches returned contexts to bursts by order alone and does not check ctx tuser. A
context returned for a burst of a flow that has since been deleted, or of a direction that has
ended, is accepted and discarded. ``s<n>_ctx_tready`` never depends on ``m<n>_scan_tready``.

Ordering
--------

The following orders hold at the ports. Every order not listed is free.

* Pass-through keeps the arrival order of the frames of each port that the parser decides (codes
  1 to 7 and 18), and the arrival order of the frames of each port that enter the lookup and
  have the same flow key. Frames of different flow keys, and frames of one key that were decided
  by the parser and by the lookup, may leave in another order.
* Packets of one flow that arrive on one port are processed in arrival order. Packets of one flow
  that arrive on different ports are processed in an order that is free, and so is the order of a
  reassembled datagram relative to packets of its flow that arrive after its completing fragment.
  Overlap resolution, RST validity and window checks follow the processing order.
* The bytes of a direction reach the scanner in offset order on its lane (see `Scanner streams`_).
  Bursts of different directions, on one lane or on two, are in a free order.
* Contexts are returned in the burst order of their lane.
* Events enter the queue in the order they are raised.
* Statistics counters are updated some cycles after what they count, so a testbench reads them
  after the traffic has drained.

Events
------

Every event carries ``event_t``: kind, flow ID, direction, a sequence number and a 26-bit detail.
Events of a packet that has no flow carry flow ID 0 and direction 0. The packet fields of the
detail are the payload length in bits 13:0, and bits 25:14 are zero. The fragment
fields are the offset in 8-byte units in bits 12:0, the fragment payload length in 8-byte units,
rounded up, in bits 23:13, and the MF (or M) flag in bit 24. For fragment events seq holds the
identification, zero-extended for IPv4.

.. list-table::
   :header-rows: 1
   :widths: 5 22 25 48

   * - Code
     - Kind
     - seq
     - Raised when, and detail
   * - 0
     - EVENT_OUT_OF_WINDOW
     - Packet sequence number
     - A packet or RST outside the window, payload beyond a FIN, or a FIN before buffered bytes.
       Packet fields.
   * - 1
     - EVENT_RST_INEXACT
     - RST sequence number
     - An in-window RST that is not exact. Packet fields.
   * - 2
     - EVENT_RST_VALID
     - RST sequence number
     - A valid RST. Packet fields.
   * - 3
     - EVENT_TABLE_FULL
     - Packet sequence number
     - A new flow found the stash full. Packet fields.
   * - 4
     - EVENT_RETRANS_DIFFER
     - First overlapped sequence number
     - Overlapped bytes differ from the buffered ones. Bits 13:0 hold the overlap length and bit
       14 the policy applied (1 last-wins). One event per packet or datagram.
   * - 5
     - EVENT_NINTH_HOLE
     - Packet sequence number
     - A packet would open a ninth hole. Packet fields.
   * - 6
     - EVENT_PAWS
     - Packet sequence number
     - A packet failed the timestamp check. Packet fields.
   * - 7
     - EVENT_FRAG_OVERLAP
     - Identification
     - An overlapping fragment was dropped. Fragment fields.
   * - 8
     - EVENT_FRAG_TINY
     - Identification
     - A tiny first fragment was dropped. Fragment fields.
   * - 9
     - EVENT_FRAG_OVERSIZE
     - Identification
     - A datagram grew beyond 9,216 bytes and was discarded. Fragment fields.
   * - 10
     - EVENT_FRAG_TIMEOUT
     - Identification
     - An incomplete datagram expired. Detail zero.
   * - 11
     - EVENT_QUOTA_FLUSH
     - In-order point before the flush
     - A direction was flushed. Bits 23:0 hold its blocks, bits 25:24 the cause (0 quota, 1 segment
       index full).
   * - 12
     - EVENT_PRESSURE_FLUSH
     - In-order point before the flush
     - A direction was flushed under pool pressure. Bits 23:0 hold the blocks the direction held
       when it was flushed.
   * - 13
     - EVENT_POOL_EMPTY
     - Packet sequence number
     - A store found the pool empty, once each time it runs out. Bits 1:0 hold the pool (0
       blocks, 1 index nodes).
   * - 14
     - EVENT_HANDLES_EMPTY
     - Packet sequence number
     - A new flow found no free handle, once each time they run out (again only after a deleted
       flow has returned a handle). Packet fields.
   * - 15
     - EVENT_FRAG_TABLE_FULL
     - Identification
     - A new datagram found 4,096 open. Fragment fields.
   * - 16
     - EVENT_SEG_ARRAYS_EMPTY
     - Packet sequence number
     - A direction needed a segment array and none was free, once each time they run out.
       Packet fields.
   * - 17
     - EVENT_OVERSIZE
     - Zero
     - A frame longer than 9,600 bytes was dropped. Bit 25 holds the port and bits 13:0 the
       frame length, saturated at 16,383.

DRAM
----

Regions
~~~~~~~

Every region starts at its base register. The sizes follow from the size registers. At full size
the regions take about 3.4 GiB.

.. list-table::
   :header-rows: 1
   :widths: 24 40 16 20

   * - Region
     - Layout
     - Size
     - Full size
   * - Flow table
     - Bucket b at 256b, way w at +64w, one 64-byte record each
     - 256 x 2^TABLE_SIZE
     - 256 MiB
   * - Block pool
     - Block p at 256p
     - 256 x POOL_BLOCKS
     - 2 GiB
   * - Link table (index nodes)
     - Node i at 256i
     - 256 x NODE_COUNT
     - 512 MiB
   * - Block free stack
     - 4-byte entries
     - 4 x POOL_BLOCKS
     - 32 MiB
   * - Segment arrays
     - Array i at 256i
     - 256 x 2^SEG_ARRAYS
     - 64 MiB
   * - Segment-array free stack
     - 4-byte entries
     - 4 x 2^SEG_ARRAYS
     - 1 MiB
   * - Handle free stack
     - 8-byte entries (flow IDs with their generation)
     - 8 x HANDLE_COUNT
     - 32 MiB
   * - Context slots
     - Handle h, direction d at 128h + 64d
     - 128 x HANDLE_COUNT
     - 512 MiB
   * - Fragment descriptors
     - Descriptor i at 512i
     - 2 MiB
     - 2 MiB
   * - Index-node free stack
     - 4-byte entries
     - 4 x NODE_COUNT
     - 8 MiB

The contents of the regions are private to the block, and a testbench models DRAM as plain memory.

AXI usage
~~~~~~~~~

Every transaction covers 1 to 4 beats of 64 bytes within one 256-byte aligned unit, and is issued
on the port given by the XOR of address bits 39:8, so all traffic of one unit uses one port. Both
ports address the same memory with full 40-bit addresses.

* Each port has at most 128 reads outstanding, counted from the AR handshake to the last R beat.
* IDs are 8 bits wide and chosen by the block. The subordinate may reorder transactions with
  different IDs and must keep the AXI order of transactions with the same ID. It must return the
  beats of one read burst together, without interleaving beats of another burst between them.
* An AW is issued only when all the data of its burst is buffered. W beats follow AW order and
  never wait for a B or R response.
* A read of bytes written by an earlier write is issued only after the write's B response. Two
  writes to the same bytes that are outstanding together use the same ID.
* ``bready`` and ``rready`` are low in reset. Outside reset ``rready`` can be low for a few cycles
  when both ports return a beat for the same client.
* An SLVERR or DECERR response is counted in ``STAT_AXI_ERRORS<n>`` and otherwise ignored, so read
  data is used as returned. The testbench DRAM model answers OKAY.

Targets
-------

The targets below are measured by the top-level tests and ``make synth``. The first four are the
customer's requirements. The fifth is a design figure that the drain structure is sized for.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Measuring conditions
   * - Line rate on both ports, zero ingress backpressure cycles
     - Frames of 65 to 1,518 bytes on both ports back to back, 1,024 active flows, 0%, 5% and 10%
       of TCP packets out of sequence, DRAM model with 120-cycle latency, scanner always ready.
       Measured by ``STAT_BACKPRESSURE0`` and ``1``.
   * - At least 80% of allocated block bytes hold payload
     - Segments uniform from 64 to 1,460 bytes, up to eight holes per flow. Payload bytes buffered
       over 256 x (POOL_BLOCKS - STAT_FREE_BLOCKS). Segment-array and index-node bytes are reported
       beside the figure.
   * - At most 6 Mbit of on-chip SRAM
     - As reported by ``make synth``
   * - First payload byte at the scanner within 48 cycles
     - In-order packet of a cached flow (record in the record cache and the direction's context
       slot in the context cache), from the packet's last beat at ``s<n>_rx`` to its first data
       byte at ``m<n>_scan``, scanner ready. The figure with a context-slot miss is reported
       beside it.
   * - One direction drains at the lane rate
     - A single direction with a long drain of 256-byte blocks scattered over the pool, DRAM model
       with 120-cycle latency, scanner always ready

Each port carries 294 million beats a second at 65-byte frames (147 Mpps, two beats each), against
384 million a second at 384 MHz.

Internal rules
--------------

The following rules are not visible at the ports. They constrain the units and will move into the
unit chapters as those are written.

1. A drain records, when it is created, the number of cut-through packets its lane had been given
   for the direction. It starts only once the lane has delivered that many and the direction's
   side queue (bursts waiting for a context return) is empty, so a fill packet that stepped aside
   for a context is never overtaken by the drain it created.
2. A segment's blocks are listed in leaf index nodes of 256 bytes, each holding up to 31 block
   entries of 8 bytes and a pointer to the next leaf. One DRAM read gives a drain up to 31
   successive blocks wherever they lie, so a single direction can drain at the lane rate on a
   fragmented pool. Index nodes are allocated from the link-table region through their own free
   stack.
3. Each segment has a root node of up to 31 leaf pointers keyed by the start sequence number of
   each leaf, so the block under any byte is found with at most two dependent reads. Overlap walks
   have no depth bound and last-wins applies at any depth. A segment after the in-order point
   therefore holds at most 961 blocks, which caps ``DIR_QUOTA``. A direction whose root node of
   such a segment is full is flushed as if it had reached its quota. The segment that ends at the
   in-order point is never read through its root again, so a store that extends it restarts its
   root at its tail leaf, and in-order bytes are never refused or flushed for a full root. A prepend goes in front of the entries of the segment's first leaf, and a
   merge packs the next segment's first leaf behind the tail leaf at every hole, whenever the
   entries fit in 31. Every two neighbouring leaves then hold at least 32 entries, so a root fills
   at no fewer than 481 blocks for any arrival order. Descending packets of one block fill every
   leaf and fill a root at 961 blocks.
4. An overlap compare or in-place overwrite, and the index-node reads that find its bytes, wait
   until every earlier store plan that covers the same bytes or writes those nodes has issued its
   writes to cro_mem. Only the waiting direction is parked.
5. An initial SYN on a reset or closed flow deletes the old flow and creates the new one, with a
   new handle and generation, in one pipeline operation, so the reconnect is tracked and scanned
   even while the old flow's drains finish. A reassembled datagram whose lookup deletes the old
   flow and creates it again (an expired flow, or a SYN datagram on a reset or closed flow) has the
   same outcome when the old flow holds segments or an open stream. The old flow is deleted as by
   ``SEG_DELETE``, and the datagram is then stored (``SEG_DATAGRAM``) or refused under the new
   flow ID, with both directions of the new flow starting empty. Its chain is returned only when
   the store is refused.
6. When a reassembled datagram overlaps buffered bytes, the overlapped bytes are compared. Where the
   buffered bytes win (first-wins), they are copied into the datagram's blocks before those are
   linked. The blocks that the datagram's blocks replace are then freed.
7. A drain is pushed to its ready list, and an extension published to it, only once every store
   plan of its direction created before the push or extension has issued its writes. A store plan
   whose direction's previous plan arrived on the other port hands none of its writes to cro_mem,
   index-node words included, before that plan has issued.
8. The slot flag of a cut-through notice (``ctx_valid``) and of a drain (``drain_t.ctx_valid``)
   tells cro_emit that a burst of the direction in the mode current at the verdict comes before
   the one the flag is read for, so the direction's context slot in DRAM holds data of the flow
   (the record's ``ctx_valid``, with ``ctx_replay`` equal to ``SCAN.MODE``). A cut-through
   packet and an in-order store set the record's flag, because their bursts come before any
   later payload of the direction. So does a segment result that leaves a drain in the
   direction's array (after a refused in-order packet, a pressure flush or a quota flush). A
   store beyond the in-order point does not, because the packet that fills its hole is delivered
   first. A segment array keeps its own flag, set by a
   cut-through packet and by a drain's pop. cro_emit treats a flagged slot as data of the flow
   and reads it only when the direction's entry is not in its context cache.
   A present entry decides by its own tag, so a packet decided before a mode change and sent after
   it keeps the direction's history.
9. A pressure flush enters the lookup by flow key, so the largest-flow tracker keeps the key of
   every direction it tracks. cro_seg reports a store's new block count in the cycle it returns
   the store's result, with ``cro_track_if.keyed`` set. In that cycle it reads the key over
   ``cro_seg_if`` (``key_tag``, ``key``) from dispatch, where the operation's tag names the wait
   slot that holds the request and its key until the result has been taken. A report made later
   than the result could read a reused slot, and a report that is not a store's carries no key.
   Such a report can change or free a tracked entry but does not start one.
