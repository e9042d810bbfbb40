Synthesis and timing
====================

``make synth`` synthesizes the whole of ``cro_tre`` for ASAP7 with the stock OpenROAD flow
(``$FLOW_HOME``) and times the netlist with OpenSTA at the slow corner. It prints the cells, the
SRAM macro bits and the worst setup slack of every unit, and the worst paths of each unit. The
clock is the single 384 MHz clock of the block, a period of 2,604 ps.

Flow
----

Yosys reads the RTL through the slang front end (``read_slang``) with ``CRO_RAM_MACROS`` defined
and maps it onto the RVT cells of the WC (SS, 0.63 V, 100 C) libraries. Every unit is kept as a
module of its own (``SYNTH_HIERARCHICAL`` with ``SYNTH_KEEP_MODULES``), so cells and paths can be
assigned to the unit they belong to. The netlist is then timed without placement, so wire loads
are ignored and the clock is ideal.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - File
     - Content
   * - ``syn/config.mk``
     - Design configuration of the OpenROAD flow: sources, defines, macros, corners and the
       floorplan settings used by a later layout
   * - ``syn/constraints.sdc``
     - Clock, input and output delays, driving cell and output load
   * - ``syn/synth.sh``
     - Runs the flow up to synthesis, then OpenSTA with ``syn/timing.tcl``, then
       ``syn/report.py``
   * - ``syn/timing.tcl``
     - Reads the netlist and the WC libraries, and writes the worst setup slack of every unit and
       the worst path into each of its five worst endpoint groups, with start point and logic depth
   * - ``syn/report.py``
     - Reads the Yosys cell statistics and the timing output, and prints the report

Results are written under ``$CRO_BUILD/syn`` (``build/syn`` by default). The report itself is
``report.txt``, the timing output ``timing.txt`` and the flow log ``flow.log``, and the flow keeps
its own logs, reports and netlist below ``logs``, ``reports`` and ``results``. ``make synth``
exits with an error when the flow or OpenSTA fails, when a report cannot be read, when a line of
the timing output cannot be parsed, or when the section of a unit is missing.

Synthesis uses ``ABC_AREA``, the shorter of the two mapping scripts of the flow, because the speed
script had not mapped cro_emit (about 254,000 gates) after 16 minutes. Even so the whole design
takes more than an hour: the coarse passes take about 35 minutes, cro_emit maps in 14 minutes and
cro_fcache reaches abc with about 735,000 gates. ``make synth BLACKBOX="cro_fcache cro_flow"``
leaves the named units out as black boxes, with their ports unconstrained. Their macros are still
counted, because the macro count is taken from a separate elaboration of the whole design.
``make sram`` runs that elaboration alone, in about a minute, and prints the macros and SRAM bits
of every unit without synthesizing anything. A run that keeps cro_seg needs more than 8.6 GB for
abc alone, because abc maps the unit as one netlist.

RAM mapping
-----------

Every RAM of the design is an instance of ``cro_ram_1rw`` (one port) or ``cro_ram_1r1w`` (one read
and one write port). Without ``CRO_RAM_MACROS`` both wrappers hold a behavioural array, which is
what every simulation uses. With the define, a wrapper of more than 4,096 bits instantiates
``cro_ram_1rw_macro`` or ``cro_ram_1r1w_macro`` (``rtl/common/macros.f``), which tile the array
from ASAP7 fakeram macros, and a smaller wrapper stays a flop array. The flow refuses an inferred
memory of more than 4,096 bits.

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - Wrapper
     - Macros
     - Tiling
   * - ``cro_ram_1rw``
     - ``fakeram7_256x256``, ``fakeram7_64x256``, ``fakeram7_2048x39``
     - Columns of macros across the width and rows across the depth. The row is decoded from the
       upper address bits into the chip enable, and the read data of the row that was read is
       selected by a registered row number.
   * - ``cro_ram_1r1w``
     - ``fakeregfile_128x64``, ``fakeregfile_64x64``, ``fakeregfile_32x46``
     - As above with a separate read and write row. An array of at most half the macro width packs
       two or more words into one macro row (the fold), writes one of them through ``wmask_in`` and
       selects one on the read side by the registered low address bits.

The shape is chosen at elaboration from the list of each wrapper. The shape with the fewest macro
bits wins, and of two with equal bits the one with fewer macros. The fakeram macros have no write
mask, so a one-port RAM is never folded.

The wrappers assume that a macro holds its read data through write and idle cycles, which is what
the bound checkers of the wrappers assert (``a_rdata_held``). ASAP7 provides timing views of the
macros but no usable behaviour, so the simulation models in ``dv/tb/macros`` are written to that
rule, and a RAM of a real library must be checked against it before it replaces a fakeram.
``test_ram_1rw_macro`` and ``test_ram_1r1w_macro`` in ``dv/tests/unit/common`` run the tiled
wrappers on these models (column split, row split and a fold of two).

Arrays outside the wrappers (valid, dirty and pin bits of the record cache, the key registers of
the stash, miss entries and hazard table, the tags of the context cache) are read in parallel by
their units and are flops by design. Yosys reads them with ``--no-implicit-memories`` so that they
are not inferred as memories.

Constraints
-----------

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Constraint
     - Value
     - Applies to
   * - Clock period
     - 2,604 ps
     - ``clk``
   * - Input delay, maximum and minimum
     - 859 ps, 50 ps
     - every input but ``clk``, including ``rst_n``
   * - Output delay, maximum and minimum
     - 859 ps, -50 ps
     - every output
   * - Driving cell
     - ``BUFx2_ASAP7_75t_R``
     - every input but ``clk``
   * - Load
     - 4 fF
     - every output

The input and output delays leave a third of the cycle to the logic outside the block. The SDC
holds no timing exception. Before placement the synchronized reset (``u_rst_sync``) drives every
flop through one unbuffered net, so ``syn/timing.tcl`` leaves the paths from the reset synchronizer
out of the report. The layout buffers that net and times it.

Reading the report
------------------

The first table has one row per unit and a row ``top`` for the logic of ``cro_tre`` itself (reset
synchronizer, statistics mapping, AXI flattening). The parser row ``parse0`` is the instance of
port 0 and ``parse1`` that of port 1. The rows ``sweep`` and ``track`` are the background sweep
(``cro_age_sweep``) and the largest-flow tracker (``cro_age_track``), which sit beside ``cro_age``
in ``cro_tre``. A name given to ``BLACKBOX`` is a module name, so leaving out the aging logic takes
``cro_age cro_age_sweep cro_age_track``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Column
     - Meaning
   * - cells
     - Standard cells and macros of the unit after mapping, from the Yosys statistics
   * - macros
     - Fakeram and fakeregfile instances of the unit
   * - SRAM bits
     - Storage of those macros, rows times width of each, padding included
   * - worst slack ps
     - Worst setup slack at the slow corner of any endpoint in the unit
   * - failing endpoints
     - Endpoints with negative setup slack, of all timed endpoints of the unit

The total SRAM is compared with the target of the specification, 6,000,000 bits. A path belongs to
the unit of its endpoint, and an endpoint group is the endpoint name with its bit indices removed,
so the columns of one tiled RAM or the bits of one register form one group. Its logic depth counts the cells between the launching flop or macro (or
input port) and the endpoint. A path that starts in another unit runs through a unit port, so both
units are named by the start and end points.

Because the netlist is not buffered before placement, a gate that drives the address or enable
pins of a tiled RAM carries the pin load of every macro of the array (5 fF each on the
fakeregfile macros). A path that ends on such a pin is then dominated by that one gate, and a
layout buffers the net only if the logic before it leaves room. The address and enable of a
large array should therefore come straight from registers, as those of the descriptor table of
cro_parse do.

Results
-------

Each run below synthesizes a few units and leaves the rest out as black boxes, so paths from and
to the units left out are not timed. Slack is the worst setup slack at the slow corner on the
netlist before placement.

Control, memory and aging units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth BLACKBOX="cro_parse cro_flow cro_fcache cro_emit cro_seg cro_buf cro_frag"``
synthesizes cro_tcpst, cro_mem, cro_csr and the three aging modules together. It took about 25
minutes, and Yosys peaked at 2.8 GB. Every endpoint meets the clock, so none of these units was
changed for timing.

.. list-table::
   :header-rows: 1
   :widths: 24 14 18 22

   * - Unit
     - Cells
     - Worst slack (ps)
     - Failing endpoints
   * - cro_tcpst
     - 15,023
     - 1,943.0
     - 0 of 6,794
   * - cro_mem
     - 167,444
     - 673.0
     - 0 of 21,125
   * - cro_csr
     - 209,030
     - 1,272.9
     - 0 of 32,904
   * - cro_age
     - 908
     - 2,152.4
     - 0 of 88
   * - cro_age_sweep
     - 4,821
     - 1,643.0
     - 0 of 1,156
   * - cro_age_track
     - 23,989
     - 1,659.7
     - 0 of 3,946
   * - top
     - 95
     - 1,225.9
     - 0 of 1,390

The worst path of cro_mem starts at the ``wready`` input of AXI port 1 and ends at the occupancy
count of the write-data queue (18 cells). The write-address decode of the register bus limits
cro_csr (40 cells), and the top row is limited by the AXI write-address outputs of cro_mem.

cro_emit
~~~~~~~~

``make synth BLACKBOX="cro_parse cro_flow cro_fcache cro_tcpst cro_mem cro_csr cro_age
cro_age_sweep cro_age_track cro_seg cro_buf cro_frag"`` synthesizes cro_emit alone. On the tree
before the timing changes it gave 524,455 cells and a worst slack of -2,040.4 ps, with 16,234 of
61,003 endpoints failing. The run took about 90 minutes on a shared machine, abc alone about 45,
and Yosys peaked at 7.5 GB. The failing paths, grouped
by endpoint with ``sta`` on the same netlist, were of three kinds:

* the claim path: a lane picks the head, a side queue or a drain for a burst, the cache looks the
  direction up in its tags, and the grant drives the tag state, the data RAM read, the lane's burst
  registers and the cache's response registers (about -0.9 to -1.1 ns at those endpoints);
* the same lookup continued through a claim that found no entry into the allocation, the
  reference counts, the victim pointers and the prefetch queues (to -2,040 ps);
* RAMs whose read enable or address followed the lane's pop: the lane FIFO, the side-queue RAM, the
  prefetch queues, the piece queue and the drain ring (-100 to -900 ps).

The second and third kinds were removed: a claim that finds no entry asks for its allocation in the
next cycle, the allocation no longer looks at the claims of its cycle, the RAM FIFOs read ahead
into three staged entries (``cro_fifo`` parameter ``AHEAD``), the side queues write through a
register and choose their read from flops, and the drain ring keeps three output entries.

The same command on the tree with the first two of these changes (the allocation, the FIFO read
ahead and the side queues) gave the figures below. It took 68 minutes, and Yosys peaked at 9.7 GB.
The drain ring change and the one-cycle-late delivered-packet count came after this run and have
not been synthesized.

.. list-table::
   :header-rows: 1
   :widths: 30 16 18 22

   * - Tree
     - Cells
     - Worst slack (ps)
     - Failing endpoints
   * - before the changes
     - 524,455
     - -2,040.4
     - 16,234 of 61,003
   * - allocation, read ahead, side queues
     - 584,408
     - -1,357.9
     - 7,284 of 68,527

The worst paths run through the claim. The worst ends at the read enable of the context data RAM
(-1,357.9 ps, 102 cells from a side queue's stage pointer), followed by the tag state written by
the grant (-1,108.7 ps), the entry index a side queue learns from a refused claim (-1,091.0 ps),
the cache's response registers and the lane's burst registers (about -0.9 to -1.1 ns). Smaller
failures follow the claim's lookup into the registered absent claim (-591.6 ps) and the lane's
beat decision into the entry references (-421.3 ps), the delivered-packet count (-247.7 ps), the
drain ring, its piece and slot counts (-197.4 to -47.0 ps) and the notice count (-147.9 ps). Taking the claim off the cycle of the pick needs a registered claim, which
costs a cycle per burst, so the back-to-back claim of the next packet would also have to move a
cycle earlier. That has not been done.

Control half of cro_seg
~~~~~~~~~~~~~~~~~~~~~~~

``make synth BLACKBOX="cro_parse cro_flow cro_fcache cro_tcpst cro_emit cro_mem cro_csr cro_age
cro_age_sweep cro_age_track cro_buf cro_frag cro_seg_store"`` keeps only the control half of
cro_seg. The run was stopped after abc had mapped for 15 minutes and held 5.6 GB, because less than
3 GB of the machine was left for the other runs. No timing was obtained, and the store half
(``cro_seg_ctrl`` left out instead) has not been run.

SRAM
----

The table below was read from the macro count of the ``make synth`` runs above, which is taken
from an elaboration of the whole design exactly as ``make sram`` does. Padding is included, so a
wrapper that does not fill its macros costs the whole macro.

.. list-table::
   :header-rows: 1
   :widths: 40 15 20

   * - Unit
     - Macros
     - SRAM bits
   * - cro_parse, port 0
     - 124
     - 424,448
   * - cro_parse, port 1
     - 124
     - 424,448
   * - cro_flow
     - 82
     - 162,688
   * - cro_fcache
     - 144
     - 4,548,096
   * - cro_emit
     - 152
     - 625,664
   * - cro_seg
     - 224
     - 679,168
   * - cro_buf
     - 12
     - 17,664
   * - cro_frag
     - 42
     - 815,104
   * - cro_mem
     - 26
     - 38,272
   * - cro_age_sweep
     - 6
     - 8,832
   * - cro_tcpst, cro_csr, cro_age, cro_age_track, top
     - 0
     - 0
   * - Total
     - 936
     - 7,744,384

The total is 1,744,384 bits over the target of 6,000,000 bits. The record cache alone takes
4,548,096 bits.
