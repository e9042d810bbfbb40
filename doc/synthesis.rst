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
port 0 and ``parse1`` that of port 1.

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
