Register unit (cro_csr)
=======================

cro_csr is the AXI4-Lite subordinate behind ``s_csr``. It holds every register of the register
map, drives the configuration that the other units read, counts the statistics, keeps the event
queue and drives ``irq``. The unit is built from four blocks:

* ``cro_csr_axil``, the bus front end, which accepts one read and one write at a time and turns
  them into single-cycle read and write strobes;
* ``cro_csr_regs``, the register file with the address decoder, the range and lock checks, the
  interrupt sources and the ``cfg_t`` output;
* ``cro_csr_counters``, the 64-bit statistics counters and the shadow register for the high words;
* ``cro_csr_events``, the event queue, which accepts up to one event per source every cycle.

Every register is a flop, and ``cfg`` is driven straight from those flops, so a unit sees a
written value in the cycle after the write is performed. The register behaviour seen by software
is specified in the Interface chapter (Registers, Statistics counters and Events). This chapter
gives the structure and the cycle timing behind it.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 18 58

   * - Port
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous reset, active low
   * - ``s_csr_*``
     - AXI4-Lite subordinate
     - Register port, 16-bit address and 32-bit data. Address bits 1:0 and the protection
       bits are ignored.
   * - ``irq``
     - out
     - Level interrupt, from a flop
   * - ``cfg``
     - ``cro_cfg_if.csr``
     - ``cfg.cfg`` (``cfg_t``) out to the units, ``cfg.status`` (``status_t``) in from them
   * - ``events[EVENT_SOURCES]``
     - ``cro_event_if.sink``
     - One ``event_t`` per source and cycle. There is no ready, because the queue never stalls
       a source.
   * - ``stat``
     - ``cro_stat_if.sink``
     - ``COUNT`` = ``STATS`` (64). Counter i adds ``amount[i]`` in every cycle with ``inc[i]``
       high.

``EVENT_SOURCES`` defaults to 8 (two parsers, pipeline, seg, frag, age, emit and buf). The top
connects each unit to one source and maps the increments of every unit onto the ``stat_e``
indices.

Testbench harness
~~~~~~~~~~~~~~~~~

``tb_cro_csr`` (dv/tb) wraps cro_csr with eight event sources and flat ports for cocotb. The
``s_csr_*`` ports and ``irq`` keep their names, and ``cocotbext.axi`` ``AxiLiteMaster`` connects
with the prefix ``s_csr``.

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Port
     - Direction
     - Description
   * - ``cfg``
     - out
     - ``cfg_t``
   * - ``status``
     - in
     - ``status_t``
   * - ``event_valid[7:0]``
     - in
     - Event of source s is raised in a cycle with bit s high
   * - ``event_data[7:0]``
     - in
     - Packed array of eight ``event_t`` (96 bits each), source s in bits 96s+95 to 96s
   * - ``stat_inc[63:0]``
     - in
     - Increment strobes, indexed by ``stat_e``
   * - ``stat_amount[63:0][15:0]``
     - in
     - Increment amounts, counter i in bits 16i+15 to 16i

Bus front end
-------------

The front end captures the write address and the write data in holding registers, in either order,
and lowers ``awready`` and ``wready`` for each one it holds. When both are held the write is
performed in the next cycle. The register file answers with an error flag in the same cycle,
which becomes ``bresp``, and both holding registers are released when the response is taken.
A read address is held in the same way and released when the read data is taken.

A read is performed in the cycle after its address is accepted. If a write is performed in that
cycle, the read waits one cycle, so a read and a write are never performed together and a read
that follows a write into the same cycle sees the written value. ``awready``, ``wready`` and
``arready`` are ``rst_n`` gated with the holding flags, so the port accepts an access in the first
cycle after reset ends and none while ``rst_n`` is low. ``bvalid`` and ``rvalid`` are gated with
``rst_n`` too and fall in the cycle reset is asserted.

.. list-table:: Access timing, in cycles
   :header-rows: 1
   :widths: 60 40

   * - Step
     - Cycle
   * - Last of the AW and W handshakes
     - H
   * - Write performed, registers and ``cfg`` updated at the end of the cycle
     - H + 1
   * - ``bvalid``, and the new value on ``cfg``
     - H + 2
   * - AR handshake
     - A
   * - Read performed (A + 2 if a write is performed in A + 1)
     - T = A + 1
   * - ``rvalid``
     - T + 3

Register file
-------------

One decoder maps an address to its access type (RO, RW, RWS, WO, RC or unmapped) and its present
contents. It serves the read address and, separately, the write address. For a write the byte
strobes are merged into the present contents and the range check runs on the merged word. The
write is committed only if the access type allows it, the register is not locked and the merged
value is in range. Otherwise nothing changes and the response is SLVERR. Reserved bits are not
stored, so they read as zero.

The first committed write of ``CTRL`` with ``ENABLE`` set after the strobes sets the lock flag,
which stays set until reset and turns every RWS write into SLVERR. Clearing ``ENABLE`` later does
not unlock.

Words +0x14 to +0x1C of each overlap-policy entry are reserved. They read as zero with OKAY, and a
write is answered SLVERR as for a read-only register.

``cfg.status`` is registered once on entry. ``STATUS`` and the gauges are built from the registered
copy.

.. list-table:: STATUS and interrupt sources
   :header-rows: 1
   :widths: 30 70

   * - Bit
     - Source
   * - ``STATUS.READY``
     - ``CTRL.ENABLE`` and ``status.table_ready``
   * - ``STATUS.CLEARING``
     - Lock flag set and ``status.table_ready`` low
   * - ``STATUS.LOCKED``
     - Lock flag
   * - ``STATUS.PRESSURE``
     - ``status.pressure``
   * - ``INT_STATUS.EVENT``
     - Event count above ``EVENT_THRESHOLD``, not stored
   * - ``INT_STATUS.OVERFLOW``
     - Set in the cycle after the queue loses an event
   * - ``INT_STATUS.PRESSURE``
     - Set on a rising edge of ``status.pressure``
   * - ``INT_STATUS.READY``
     - Set on a rising edge of ``status.table_ready``

The sticky bits are updated as ``(sticky & ~clear) | set``, so a source set in the cycle of its
INT_CLEAR write stays set. ``irq`` is registered from ``INT_STATUS & ~INT_MASK``.

Because ``cfg.status`` is registered, a change of ``status`` in cycle s is visible to reads
performed from s + 1, the sticky bits change at the end of s + 1 and ``irq`` follows in s + 3.

Statistics counters
-------------------

A full 64-bit add per counter in one cycle does not close at 384 MHz, so every counter is split
into a 32-bit low word, a 32-bit high word and a carry flop. In each cycle the low word adds its
16-bit amount and stores the carry out, and the high word adds the carry stored in the cycle
before. The value of the counter is therefore ``{high + carry, low}`` at every cycle boundary.
Every counter can take an increment in every cycle, and each has its own input register for
``inc`` and ``amount``.

Only the mapped, non-gauge indices have counters (0 to 18, 32 to 54 without 42, 48, 49 and 50,
and 61 to 63), 41 in all. Increments on the other indices are ignored. ``STAT_EVENT_OVERFLOWS`` (47) counts the
losses of the event queue inside cro_csr, so the top leaves ``stat.inc[47]`` low and its value is
ignored.

A read is taken in two stages. In the cycle the read is performed the low word, high word and
carry of the addressed counter are registered. In the next cycle the carry is added to the high
word. A read of a low word returns the low word and writes the sum into the shadow register, and a
read of a high word returns the shadow register. A gauge returns its ``status`` field as the low
word and writes zero into the shadow. An unmapped index answers SLVERR and leaves the shadow
unchanged.

An increment presented on ``stat`` in cycle c reaches the low word at the end of cycle c + 1, so a
read performed in cycle T includes every increment presented up to cycle T - 2 and none presented
later.

Event queue
-----------

The queue holds 256 events in eight banks of 32 rows, each a ``cro_ram_1r1w`` of 96 bits. The
number of banks is ``EVENT_SOURCES`` rounded up to a power of two. Slot k of the queue is row
k / 8 of bank k mod 8, so consecutive slots lie in different banks and eight events can be
written in one cycle.

The events of one cycle are registered on entry. In the next cycle each raised event gets a rank,
the number of raised events from lower-numbered sources, and the free space is the number of empty
slots plus one if a pop is performed in the same cycle. The events with a rank below the free
space are accepted, and the event of rank r is written to slot ``tail + r``. Each bank therefore
receives at most one write. Events beyond the free space are lost. Their number is registered and
feeds ``STAT_EVENT_OVERFLOWS`` and ``INT_STATUS.OVERFLOW``. Events raised in the same cycle enter
in source order, and events of different cycles in the order they were raised.

A read of ``EVENT_POP`` performed with a nonempty queue reads the head slot from its bank, and the
entry is copied into the ``EVENT_SEQ``, ``EVENT_FLOW`` and ``EVENT_INFO`` registers one cycle
later. The count in the read data is the count before the pop minus one and does not include events
accepted in the same cycle. A pop of an empty queue clears the three registers.

When the queue is full and a pop and a push meet in one cycle, the push writes the slot that the
pop reads. The 1R1W wrapper returns the old contents for a read of the address being written, so
the popped event is the old one and the new event is kept.

.. list-table:: Event timing, for an event raised in cycle c
   :header-rows: 1
   :widths: 60 40

   * - Step
     - Cycle
   * - Accepted or lost
     - c + 1
   * - Included in ``EVENT_COUNT`` and visible to a pop performed in
     - c + 2
   * - ``INT_STATUS.EVENT`` for reads performed in, and ``irq`` in
     - c + 2, c + 3
   * - ``INT_STATUS.OVERFLOW`` for reads performed in, and ``irq`` in
     - c + 3, c + 4
   * - Loss included in ``STAT_EVENT_OVERFLOWS`` for reads performed in
     - c + 4

Reset
-----

Every control flop, counter and register is reset, and the event queue and the counters are empty
after reset. Events and increments presented while ``rst_n`` is low are dropped. An access that was
in progress when reset was asserted is abandoned, and no response is given for it.

Timing
------

The longest paths are the write check (decode of the write address, strobe merge, range compare
and commit enable), the event acceptance (rank, free space and the eight-to-one select of each
bank's write data) and the 64-to-one counter select. Each has a register on both ends. Every
adder is at most 33 bits wide, and the carry split keeps the counter update to one such add.

Assertions
----------

``cro_csr_chk`` is bound to cro_csr and checks the following properties:

* no ready and no valid on the port while ``rst_n`` is low;
* ``bresp``, ``rdata`` and ``rresp`` held while their valid waits, and the manager's address and
  data held while their valid waits;
* ``awready``, ``wready`` and ``arready`` low while an accepted access has not had its response
  taken, a write response only after both AW and W, and read data only after AR;
* event count at most 256, never overfilled, stepping by accepted events minus pops, no pop of
  an empty queue, and a loss only in a cycle that leaves the queue full;
* ``INT_STATUS.EVENT`` low with an empty queue, and ``irq`` equal to the previous cycle's
  ``INT_STATUS & ~INT_MASK``.
