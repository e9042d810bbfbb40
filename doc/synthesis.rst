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
     - Reads the Yosys cell statistics and the timing output, and prints the report. For
       ``make sram`` it also reads the slang dump of the RAM wrappers.

Results are written under ``$CRO_BUILD/syn`` (``build/syn`` by default). The report itself is
``report.txt``, the timing output ``timing.txt`` and the flow log ``flow.log``, and the flow keeps
its own logs, reports and netlist below ``logs``, ``reports`` and ``results``. ``make synth``
exits with an error when the flow or OpenSTA fails, when a report cannot be read, when a line of
the timing output cannot be parsed, or when the section of a unit is missing.

Synthesis uses ``ABC_AREA``, the shorter of the two mapping scripts of the flow, because the speed
script had not mapped cro_emit (about 254,000 gates) after 16 minutes. Even so the whole design
takes more than an hour: the coarse passes take about 35 minutes and cro_emit maps in 14 minutes.
cro_fcache reached abc with about 735,000 gates before its write queues were rebuilt (Units
synthesized alone) and was not mapped after three hours. ``make synth BLACKBOX="cro_fcache cro_flow"``
leaves the named units out as black boxes, with their ports unconstrained. Their macros are still
counted, because the macro count is taken from a separate elaboration of the whole design.
``make sram`` runs that elaboration alone, in about a minute, and prints the macros and SRAM bits
of every unit without synthesizing anything. cro_seg is kept as a module per part (``SEG_PARTS``
in ``syn/config.mk``: the array pipe with its case decision and apply steps, the miss engine, the
plan builder, the ready lists, the control wrapper and each port's store engine), so abc maps one
part at a time. Mapped as one netlist, cro_seg made abc exceed the memory of the machine.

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
       selects one on the read side by the registered low address bits. With ``WRITE_AHEAD`` set
       the write address and data arrive a cycle before the write enable and are registered in
       the wrapper, and every macro of a folded array decodes its lane mask into a register of its
       own.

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
changed for timing. The cro_tcpst row is from a later run of cro_tcpst alone
(``make synth BLACKBOX="cro_parse cro_flow cro_fcache cro_emit cro_seg cro_buf cro_frag cro_mem
cro_csr cro_age cro_age_sweep cro_age_track"``) on the cro_tcpst that leaves the window of a SYN
unscaled and refuses payload beyond a FIN.

.. list-table::
   :header-rows: 1
   :widths: 24 14 18 22

   * - Unit
     - Cells
     - Worst slack (ps)
     - Failing endpoints
   * - cro_tcpst
     - 16,904
     - 1,978.1
     - 0 of 6,772
   * - cro_mem
     - 170,243
     - 542.0
     - 0 of 21,167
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

The cro_mem row is from a later run of cro_mem alone (``make synth BLACKBOX="cro_parse cro_flow
cro_fcache cro_tcpst cro_emit cro_csr cro_age cro_age_sweep cro_age_track cro_seg cro_buf
cro_frag"``) on the cro_mem whose granted reads hold off writes to their write ID until the AR
handshake (:doc:`mem`, Ordering). Its worst path runs from ``rst_n`` to the occupancy count of
the write buffer (20 cells). The write-address decode of the register bus limits
cro_csr (40 cells), and the top row is limited by the AXI write-address outputs of cro_mem.

cro_emit
~~~~~~~~

``make synth BLACKBOX="cro_parse cro_flow cro_fcache cro_tcpst cro_mem cro_csr cro_age
cro_age_sweep cro_age_track cro_seg cro_buf cro_frag"`` synthesizes cro_emit alone. On this
release's cro_emit it gave 535,028 cells and a worst slack of -2,026.6 ps, with 16,896 of 61,009
endpoints failing, and the run took about 70 minutes on a shared machine. On cro_emit before its
drain reads chained the next leaf read from a leaf header (:doc:`emit`, Reads in flight), it gave
524,455 cells and -2,040.4 ps, with 16,234 of 61,003 endpoints failing. That run took about 90
minutes, abc alone about 45, and Yosys peaked at 7.5 GB. The five worst paths of this release's
run start at the side-queue stage of a lane and end in the cache's reference counts, tags and
prefetch queue, and in the read queue of the context slots, 121 to 127 cells deep. The failing paths of the earlier
run, grouped by endpoint with ``sta`` on its netlist, were of three kinds:

* the claim path: a lane picks the head, a side queue or a drain for a burst, the cache looks the
  direction up in its tags, and the grant drives the tag state, the data RAM read, the lane's burst
  registers and the cache's response registers (about -0.9 to -1.1 ns at those endpoints);
* the same lookup continued through a claim that found no entry into the allocation, the
  reference counts, the victim pointers and the prefetch queues (to -2,040 ps);
* RAMs whose read enable or address followed the lane's pop: the lane FIFO, the side-queue RAM, the
  prefetch queues, the piece queue and the drain ring (-100 to -900 ps).

Changes against the second and third kinds were tried on a separate tree: a claim that finds no
entry asks for its allocation in the next cycle, the allocation no longer looks at the claims of
its cycle, the RAM FIFOs read ahead into three staged entries, and the side queues write through a
register and choose their read from flops. The same command on that tree gave 584,408 cells and a
worst slack of -1,357.9 ps, with 7,284 of 68,527 endpoints failing, in 68 minutes with Yosys at
9.7 GB. Its worst paths run through the claim, which takes a registered claim and a cycle per
burst to fix. The changes are not in this release, because with them
``test_top.py::test_block_fill`` fails its ownership and delivery checks. Traced, the drains end
earlier, and their drain-done reports wait in the lookup pipeline, where all of them carry key 0
and pass cro_fcache one at a time, so the bench finds the design quiet while arrays are still
live. A second change on that tree, which let every claim carry a tag lookup made from flops for
each source of the lane, was stopped after 84 minutes when abc was killed for want of memory at
13.1 GB, so it gave no timing.

cro_seg
~~~~~~~

``make synth BLACKBOX="cro_parse cro_flow cro_fcache cro_tcpst cro_mem cro_csr cro_age
cro_age_sweep cro_age_track cro_emit cro_buf cro_frag"`` keeps cro_seg alone. Mapped as one
netlist, abc was killed for want of memory after 39 minutes (the Yosys process held 10.5 GB).
Mapped in parts, the run takes about 15 to 20 minutes and 2.3 GB. On this release's cro_seg it
gives 788,009 cells and a worst slack of -6,568.6 ps, with 4,823 of 118,886 endpoints failing.

The worst paths end at the decision register of stage 2 of the array pipe in ``cro_seg_front``.
They start at the fetch slots of ``cro_seg_miss`` and pass the fill image and the owner test, and
227 of their 252 cells (8.2 ns) are in the case decision (``cro_seg_decide``). Stage 3, which
applies the decision, settles the line and writes it with the line flags and the parking queues,
fails by up to 1,699.2 ps over about 104 cells. Before placement one buffer drives the write
enable of every macro of the line array, which takes 284 ps of the path into it. The case
decision must be spread over more than one cycle.

Units synthesized alone
-----------------------

Each run below keeps one unit and leaves every other unit out as a black box. Paths inside the
unit and between its ports and the ports of ``cro_tre`` are timed with the constraints above,
and paths to and from the units left out are not. The cro_flow run is ``make synth
BLACKBOX="cro_parse cro_fcache cro_tcpst cro_emit cro_mem cro_csr cro_age cro_age_sweep
cro_age_track cro_seg cro_buf cro_frag"``, and the cro_fcache runs are the same command with
``cro_flow`` in place of ``cro_fcache``. The cro_frag runs are ``make synth BLACKBOX="cro_parse
cro_flow cro_fcache cro_tcpst cro_emit cro_mem cro_csr cro_age cro_age_sweep cro_age_track
cro_seg cro_buf"``. The time is that of the two Yosys steps of the flow, read from their logs, on
a machine shared with other runs.

.. list-table::
   :header-rows: 1
   :widths: 30 14 12 16 28

   * - Run
     - Yosys time
     - Cells
     - Worst slack ps
     - Failing endpoints
   * - cro_flow
     - 27 min
     - 335,239
     - -57.4
     - 2 of 46,664
   * - cro_flow, pop of the dispatch queue decided from its head
     - 29 min
     - 362,206
     - 100.1
     - 0 of 51,302
   * - cro_flow, saved-context flag from the segment result
     - 21 min
     - 362,247
     - 187.6
     - 0 of 51,302
   * - cro_flow, data operations offered by stream-end room, direct queue heads
     - 13 min
     - 363,269
     - -11.3
     - 1 of 51,632
   * - cro_flow, a release that meets a divert held in a register (not in this release)
     - 13 min
     - 362,691
     - 26.8
     - 0 of 51,802
   * - cro_flow, with the dispatch restores for old stores
     - 12 min
     - 363,697
     - -33.1
     - 1 of 51,640
   * - cro_flow of this release, main queue of dispatch read into two front registers
     - 35 min
     - 368,458
     - 94.2
     - 0 of 52,851
   * - cro_fcache, write queues rebuilt
     - 42 min
     - 490,408
     - -44,713.1
     - 36,843 of 89,924
   * - cro_fcache, line state written at E
     - 15 min
     - 490,919
     - -110,339.6
     - 3,202 of 89,979
   * - cro_fcache, admission with its own copy of the set written
     - 13 min
     - 497,160
     - -75,369.6
     - 2,774 of 89,991
   * - cro_frag
     - 5 min
     - 121,394
     - -2,260.6
     - 768 of 14,927
   * - cro_frag, free list in words of four
     - 11 min
     - 122,141
     - 259.5
     - 0 of 14,589
   * - cro_frag, four descriptors cached in a write-back cache
     - 12 min
     - 220,687
     - 358.6
     - 0 of 31,030
   * - cro_fcache, install offered from registers, tags read from stage A, write masks
       decoded per macro
     - 50 min
     - 492,655
     - 172.6
     - 0 of 91,267
   * - cro_fcache, stage A held while a data write queue is long, and the drop of a deleted
       line whose home is a stash slot
     - 20 min
     - 494,995
     - 230.5
     - 0 of 92,224
   * - cro_fcache, every deleted line dropped, new misses held while a deletion is on its way
     - 20 min
     - 496,956
     - 203.5
     - 0 of 92,265

cro_fcache
~~~~~~~~~~

Two structures made the unit too large for abc. Each of the eight data write queues compared
every entry with the line read through an index rotated by the queue head, which put eight
8-to-1 multiplexers of 512 bits behind every data RAM. Each of the 64 miss entries read the 128
links of the merged-request queue with its own pointers, which made 128 multiplexers of 128 to 1.
The queue entry to forward is now chosen in the read cycle and read through one multiplexer, and
the links are read once for the sender and once for the popped entry. A Yosys count of simple
gates after the coarse passes and ``techmap``, taken outside ``make synth`` with the other units
as black boxes, fell from 606,655 to 354,036, and the unit then mapped in the time given above.

In the first run every failing endpoint had a path through one net, bit 0 of the set at stage D.
As the write address of the home and set-state RAMs it selects the folded lane of every macro of
those arrays, so it drove 930 loads directly and 937 through one inverter, about 4.6 pF each, with
about 30 ns on that inverter. Admission, the write queues, the pins and the miss entries all read
the same bit. The homes and set state are now written from registers a cycle after the decision
(:doc:`fcache`). In the second run the new address register also fed the compare at admission, so
the admission paths still failed through it, and in the third run admission compares a register
of its own.

In the third run these paths still failed.

.. list-table::
   :header-rows: 1
   :widths: 44 14 12 30

   * - Endpoint group (third run)
     - Worst slack ps
     - Depth
     - Start
   * - Write mask of the set-state RAM macros (``u_tags.u_state``)
     - -75,369.6
     - 2
     - ``u_tags.write_set_q[0]``
   * - Write mask of the home RAM macros (``u_tags.g_way[*].u_home``)
     - -70,293.4
     - 1
     - ``u_tags.write_set_q[0]``
   * - Admitted operation (``t_op``)
     - -1,072.0
     - 54
     - ``u_miss.need_install[63]``
   * - Read address of the home and set-state RAM macros
     - -798.0
     - 54
     - ``u_miss.need_install[63]``

The write masks were driven by the fold of ``cro_ram_1r1w_macro``, which decoded the lane from
bit 0 of the registered write address into the mask pins of every macro of the array, so one
register drove about 930 pins without a buffer. The path to ``t_op`` chose the next install among
the 64 miss entries, read its set, compared it with the sets in the pipeline and selected the
admitted operation in one cycle, and the read address of the tag RAMs was that selection.

Three changes followed (:doc:`fcache`). The home and set-state RAMs take their write address and
data a cycle ahead of the enable (``WRITE_AHEAD``), and the wrapper decodes the lane into a
register per macro. A ``keep`` attribute on those registers stops Yosys from merging them, and the
netlist of the fourth run holds all 128 of them (2 per home macro, 4 per set-state macro). The miss
entries choose the next install a cycle ahead and offer it from registers. The admitted operation
is registered in a new stage A, which drives the read address of the tag RAMs. The fourth run was
made on the tree of these changes. The fifth run added the wait of stage A while a data write
queue is long, the threshold of three queued writes and the drop of a deleted line whose home is a
stash slot (:doc:`fcache`), and the sixth the drop of every deleted line with the hold of new
misses. Both meet timing, and in both the worst path runs from the unsent flags of the miss
entries to the read address of the merged-request queue, 47 and 48 cells deep.

Every endpoint of the fourth run meets timing. The worst five endpoint groups are:

.. list-table::
   :header-rows: 1
   :widths: 44 14 12 30

   * - Endpoint group (fourth run)
     - Worst slack ps
     - Depth
     - Start
   * - Read address of the merged-request RAM macro (``u_miss.u_queue``)
     - 172.6
     - 47
     - ``u_miss.unsent[10]``
   * - Links of the merged-request queue (``u_miss.next_slot``)
     - 570.8
     - 50
     - ``u_miss.slot_used[125]``
   * - Send pointers of the miss entries (``u_miss.send``)
     - 570.8
     - 50
     - ``u_miss.slot_used[125]``
   * - Tail pointers of the miss entries (``u_miss.tail``)
     - 570.8
     - 50
     - ``u_miss.slot_used[125]``
   * - Address of data RAM bank 4 (``u_data.g_bank[4].u_bank``)
     - 710.4
     - 31
     - ``t_op[271]``

The run took 50 minutes of Yosys time with abc sharing the machine with another synthesis, and
Yosys peaked at 6.8 GB. The timing is that of the netlist without placement, so the address nets
of the tag RAMs, which still reach 8 or 16 macros each, are not yet buffered.

cro_flow
~~~~~~~~

In the first run the two failing endpoints were bits of the read pointer of the dispatch queue
(``u_dispatch.u_queue``), reached from ``u_dispatch.wait_used`` through 34 cells. The pop of the
queue went through the choice between a waiting item and the head, the 8-to-1 read of the waiting
item and the readiness of its verdict, handle and chain. The head fires only when no waiting item
does, so the pop is now decided from the head's own fields, and the free wait slots are found by a
tree of pairs instead of a count. The second run was made on the tree of that change alone, and
the third on the tree with the change of the saved-context flag that followed it (:doc:`flow`,
dispatch record) and the changes of cro_fcache described above. In the second run the worst group
was the occupancy of the dispatch queue's RAM (``u_queue.g_ram.ram_count``, 100.1 ps, 29 cells
from ``u_handles.out_valid``), and in the third the read pointer of that RAM (187.6 ps, 25 cells
from ``u_handles.empty``).

The tree with the dispatch restores for old stores failed at one endpoint by 33.1 ps, the count of
the main queue's RAM (``u_dispatch.u_queue.u_fifo.g_ram.ram_count``), 33 cells from the table's
sweep state (``u_table.sweep_state``). The path ran through dispatch's completion decision and the
pop of the queue into the read enable of the RAM. A single AOI21 gate drove that enable to the 31
macros of the RAM (158 fF) and took 1,017 ps, and its slow edge added 272 ps to the next gate. The
RAM is now read only into a free front register, judged from registers (:doc:`flow`, Dispatch),
so the completion no longer reaches the read enable. On this release every endpoint meets the
clock. The endpoints of the main queue have at least 769.8 ps of slack (the read pointer of its
RAM), and the worst five endpoint groups are:

.. list-table::
   :header-rows: 1
   :widths: 44 14 12 30

   * - Endpoint group
     - Worst slack ps
     - Depth
     - Start
   * - Used count of the stash (``u_table.u_stash.used_count``)
     - 94.2
     - 47
     - ``u_handles.out_valid``
   * - Keys of the stash (``u_table.u_stash.key``)
     - 184.9
     - 43
     - ``u_handles.out_valid``
   * - Used bits of the stash (``u_table.u_stash.used``)
     - 219.9
     - 43
     - ``u_handles.out_valid``
   * - Replay-ready queue of the hazard table (``u_hazard.u_replay_ready``)
     - 409.6
     - 54
     - ``u_handles.out_valid``
   * - Plain-ready queue of the hazard table (``u_hazard.u_plain_ready``)
     - 429.1
     - 54
     - ``u_handles.out_valid``

Holding a release that meets a divert in a register gave 26.8 ps on an earlier cro_flow, but with
it ``test_top_mixed.py::test_mixed_fragments`` found a segment array in DRAM listing a free block,
and that change is not in this release. The re-read answer of cro_parse into cro_flow is not
timed, because no run has kept both units.

cro_frag
~~~~~~~~

In the first run every failing endpoint was a write mask or write data pin of the eight
``fakeregfile_128x64`` macros of the descriptor free list (``u_tags.u_free_list``, 96 pins each).
The worst path, 36 cells, started at the row select of the table B read (``read_row_q[0]`` of
``u_tags.u_table_b``) and went through the tag rows read in the displacement check, the choice
between a push and a pop of the free list and its address into the lane decode of the folded
12-bit words. That last gate drove the 96 mask pins of one lane (480 fF) and took 3,059 ps by
itself, so taking the address from a register would not have been enough. The free list is now
a stack of words of four indices with its partial top word in flops (:doc:`frag`). Its RAM is
written a whole word at a time, so the mask pins are constant, and the written word depends on
the state alone. Yosys peaked at 2.2 GB in both runs.

In the second run every endpoint meets the clock. The worst paths run from the fragment
descriptor under work (``fd``) through 63 cells to the state register (259.5 ps) and to
``write_start`` (264.5 ps), followed by the write data of the table B and table A macros from
their own row select (478.2 ps and 547.7 ps) and the stash from the table B row select
(667.8 ps). The longer Yosys time of the second run is that of a busier machine, not of the
design.

Layout
------

``make pnr`` takes the design through the stock OpenROAD flow to a routed layout, one unit at a
time. The whole design is about 3.7 million cells, far beyond what a layout run can hold, so
every unit instance of ``cro_tre`` is laid out alone, from the same ``syn/config.mk`` and
``syn/constraints.sdc`` that ``make synth`` uses. The two parsers are laid out separately
(``cro_parse_0`` and ``cro_parse_1``), which gives fourteen layouts. The logic of ``cro_tre``
itself (reset synchronizer, statistics mapping, AXI flattening, about 95 cells) sits in no
unit and is timed only by ``make synth``.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - File
     - Content
   * - ``syn/pnr.sh``
     - Runs each layout (synthesis, die sizing, the flow to ``finish``, the checks), then the
       gate-level checks, then the report
   * - ``syn/pnr_check.tcl``
     - Reads the final database with its extracted parasitics and writes the figures the report
       judges
   * - ``syn/pnr_report.py``
     - Sizes the die of a layout, and judges and prints the results
   * - ``syn/cts_repair.tcl``
     - Timing repair after the clock tree, in place of the flow's own (below)

``make pnr`` runs every layout, smallest first, and passes only when all of them pass and the
gate-level checks pass. ``make pnr LAYOUTS="cro_age cro_tcpst"`` runs some of them, and then
fails, because the others are missing. ``PNR_JOBS=2`` runs two layouts at once, each on half the
cores. Each layout is written to ``$CRO_BUILD/pnr/<layout>``, with ``status.txt``, the flow log
``flow.log``, the figures ``check.txt``, the routed netlist ``netlist.v`` and the flow's own
``logs``, ``reports`` and ``results``. The report is ``$CRO_BUILD/pnr/report.txt``.

Units as tops
~~~~~~~~~~~~~

A unit has SystemVerilog interface ports, which the slang front end refuses on a top module.
``syn/pnr.sh`` therefore runs the read step of the flow on ``cro_tre`` (``CRO_READ=1``), and the
hook ``syn/blackbox.tcl`` keeps the unit's instance as the top and renames it to the unit's name
(``CRO_UNIT``, and ``CRO_UNIT_INDEX`` for the second parser). The rest of the flow runs with the
unit as ``DESIGN_NAME``. The unit's parameters are those of its instance in ``cro_tre``, so each
layout is the full-size unit. cro_seg is mapped in parts, as in ``make synth``, and the other
units are flattened.

Every port of the unit gets the budgets of ``syn/constraints.sdc``: 859 ps maximum and 50 ps
minimum input delay, 859 ps maximum and -50 ps minimum output delay, the ``BUFx2`` driving cell
and the 4 fF load. A path between two units therefore has a third of the cycle on each side. The
clock is propagated after the clock tree, and setup and hold are checked at the WC and BC corners.

Floorplan
~~~~~~~~~

The die is square. Its side is the larger of the side at 40% utilization plus a 2 um margin on
each side, and the side that holds the unit's ports on two layers per edge (M4 and M6 on the left
and right edges, M5 and M7 on the top and bottom) at 17.9 pins per micron of edge, filled to 85%.
Most units have thousands of ports, nearly 4,000 of them the configuration bus, so the small units
are sized by their pins.

The RAM macros are placed by the flow's macro placer with a halo of 5 um
(``MACRO_PLACE_HALO``). With a halo of 2 um the macros of cro_buf were stacked 4.5 um apart, and
the power grid step stopped because it could not fill those channels (``PDN-0179``).

Hold repair
~~~~~~~~~~~

A unit registers most of its inputs. An input reaches its flop 50 ps after the clock edge at the
port, while the clock reaches the flop after the insertion delay of the tree (112 to 146 ps at BC
in cro_age_sweep), so at the BC corner every registered input needs hold delay. The platform's
list of cells not to use takes in the ASAP7 hold buffers (``HB1xp67`` to ``HB4xp67``), and the
flow's repair after the clock tree stops at buffers for 20% of the instances. With ``BUFx2``
alone, cro_age_sweep stopped at that limit with 1,308 buffers and a hold slack of -84 ps, and
cro_tcpst, with 1,724 failing endpoints, had inserted 15,642 buffers and was still at -88.9 ps
when it was stopped. The flow's repair is therefore skipped (``SKIP_CTS_REPAIR_TIMING``), and
``syn/cts_repair.tcl`` runs the same repair with the hold buffers allowed and a limit of 100%,
followed by the same detailed placement. Hold is repaired to a slack of 20 ps
(``HOLD_SLACK_MARGIN``), because the routed wires change the BC delays after the repair: with
no margin, cro_age_sweep met hold after the clock tree and ended at -1.2 ps at BC after routing. cro_tcpst then met hold at the clock tree with 5,484
buffers (12.6% more area).

Checks
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Passes when
   * - Routing
     - No signal net with two or more pins is without a wire in ``6_final.odb``
   * - Router DRC
     - ``5_route_drc.rpt`` of the detailed router lists no violation (the report must exist)
   * - Setup and hold
     - The worst setup and the worst hold slack at WC and at BC are not negative, with the
       parasitics extracted into ``6_final.spef`` and the clock propagated
   * - Memory
     - The layout's estimated memory, 1 GB plus 0.3 GB per 1,000 cells after synthesis and 1 GB
       per 1,000 ports, fits the machine's memory divided by ``PNR_JOBS``. A layout that does not
       fit is not run and fails
   * - Gate level
     - ``dv/gls/run.sh`` passes on every routed unit netlist (X check) and on the netlist of
       ``make synth`` (X check and one top-level test), see :doc:`verification`

Layout results
~~~~~~~~~~~~~~

The four layouts below were run on this release's RTL with ``make pnr LAYOUTS="cro_age
cro_age_sweep cro_age_track"`` and ``make pnr LAYOUTS=cro_tcpst``, side by side on 8 cores and
24 GB. Each passes every check of its own, and the gate-level checks of ``dv/gls`` (X check and
``one_connection`` with the unit in gates) pass on each routed netlist. Both runs fail as a
whole, because the other layouts are missing. Slack is in ps, the die is square and the time is
that of the layout without its gate-level checks.

.. list-table::
   :header-rows: 1
   :widths: 16 10 11 8 10 10 10 10 8 7

   * - Layout
     - Cells
     - Instances
     - Die (um)
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - DRC, unrouted
     - Time (min)
   * - cro_age
     - 874
     - 916
     - 65
     - 1,257.7
     - 1,535.2
     - 24.2
     - 34.8
     - 0, 0
     - 11
   * - cro_age_sweep
     - 4,762
     - 6,614
     - 79
     - 350.3
     - 635.1
     - 67.8
     - 17.7
     - 0, 0
     - 25
   * - cro_age_track
     - 26,852
     - 27,081
     - 100
     - 676.0
     - 791.6
     - 97.0
     - 45.8
     - 0, 0
     - 39
   * - cro_tcpst
     - 16,993
     - 27,231
     - 118
     - 367.4
     - 1,124.0
     - 43.2
     - 17.4
     - 0, 0
     - 76

Cells are counted after the unit's synthesis, and instances in the final layout, with the hold
clock and hold buffers, the tap cells and the six macros of cro_age_sweep. Hold at BC ends below the
20 ps repair margin on cro_age_sweep and cro_tcpst, but above zero, which is the check.

The other ten layouts have not been run. They range from about 106,000 cells (cro_buf) to
788,000 (cro_seg), and the memory estimate of the check above refuses every one of them on this
machine. From the cell counts of ``make synth`` alone the estimate is 34.5 GB for cro_buf and
52.1 GB for cro_mem, the smallest two, before their ports are counted. The sizing step of an
earlier cro_buf layout, with 105,765 cells and 7,047 ports, gave 39.8 GB. An earlier cro_buf run, started before the estimate existed with a
halo of 5 um, passed the power grid and was stopped during placement. The requirements allow a
block past 40,000 cells to be laid out at reduced sizes, but the sizes of most units are package
constants of the specification, not unit parameters, and no reduced-size layout has been built.
Plain ``make pnr`` therefore fails. It has not been run end to end on this release, so the unit
syntheses that it runs ahead of each refusal were not timed or checked for memory. The gate-level
check of the netlist of ``make synth`` runs only with every layout, and Icarus would need about
43 GB for it (:doc:`verification`, Gate-level checks), so it has not been run either.

SRAM
----

``make sram`` elaborates ``cro_tre`` with the RAM macros as ``make synth`` does and prints two
tables. The first lists every RAM wrapper under its unit, with its depth, width, array bits
(depth times width), the macros it is tiled from and their bits. A wrapper of at most 4,096 bits
is listed as flops with no macro bits. The second gives the macros and macro bits of each unit,
the total and whether it is within the 6,000,000-bit target. Depth and width are read from a
slang dump of the elaborated design (``rams.json``, with ``rams.log`` beside it under
``$CRO_BUILD/syn``), and the run fails when a wrapper has no readable parameters or when the
macro bits of a unit's wrappers differ from the unit's count. Padding is counted, so a wrapper
that does not fill its macros costs the whole macros.

Budget
~~~~~~

The planned figures are the allocation of the architecture plan, which sums to about 5.8 Mbit.
The measured figures were read from ``make sram`` on this tree.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Unit
     - Planned bits
     - Measured bits (``make sram``)
   * - cro_parse, port 0 (ring 512 x 512, slot table 256 x about 360)
     - about 354,000
     - 343,296
   * - cro_parse, port 1
     - about 354,000
     - 343,296
   * - cro_fcache (data 4,194,304, tags 8,192 x 20)
     - 4,358,144
     - 4,548,096
   * - cro_emit (lane FIFOs 2 x 128 x 512, context cache 256 x 512 and tags)
     - about 262,000 and tags
     - 625,664
   * - cro_frag (tags and free list)
     - about 200,000
     - 393,216
   * - cro_flow, cro_seg, cro_buf, cro_mem, cro_age_sweep (stash, segment-array cache, event
       queue, cro_mem buffers, pointer and handle caches, parking and drain state)
     - about 250,000 together
     - 978,368 (220,096, 693,504, 17,664, 38,272 and 8,832)
   * - cro_tcpst, cro_csr, cro_age, cro_age_track, top
     - 0
     - 0
   * - Total
     - about 5,800,000
     - 7,231,936

The total is 1,231,936 bits over the target. Since the parser and cro_frag changes, the drain-done
queue of dispatch added 57,408 bits and the datagram path of cro_seg 14,336. The parsers are below their plan because their slot
table is sized from the lookup latency it must cover, 128 slots a port (:doc:`parse`, Sizing).
Packet rings of 256 beats would save 262,144 bits more, but they fill behind the store path at 5%
out of order, so the rings keep 512 beats. cro_frag
takes 393,216 bits of macros for 367,744 bits of tags and free list (:doc:`frag`).

Closing the gap
~~~~~~~~~~~~~~~

The changes below are proposals for units outside this budget work, with the macro bits that
``make sram`` gives for them today. None of them has been made.

.. list-table::
   :header-rows: 1
   :widths: 58 20 22

   * - Change
     - Saving
     - Cost
   * - cro_seg store engine reads payload from the packet ring and the ring keeps a frame's
       space until its store plan has issued (R25), so the four store payload buffers
       (``u_store.g_port[p].u_port.u_buffer.u_even`` and ``u_odd``, 128 x 512 each) go
     - 262,144
     - Ring space is held until the plan has issued. The 512-beat ring is already needed at 5%
       out of order, so whether it holds the longer stay must be measured with
       ``test_line_rate_out_of_order`` under ``make measure``.
   * - cro_seg build RAM (16 x 2,872 in 63 ``fakeregfile_32x46``, half of every macro empty)
       held as 32 rows of 1,436 bits, two rows an entry
     - 45,632
     - Two cycles a build read or write
   * - cro_seg parking, report and count FIFOs (16 x 518 each, 12 macros each) held as 32 rows of
       259 bits
     - 26,496
     - Two cycles an entry
   * - cro_emit slot write queues (``u_slot.g_writes[l]``, 8 x 535, 4,280 bits in 12 macros each)
       narrowed to 512 bits or seven entries, so each stays in flops
     - 35,328
     - 8,192 flop bits
   * - cro_emit lane FIFOs (128 x 603) and side stores (64 x 604) narrowed to 576 bits, one macro
       column less each
     - 24,576
     - 27 and 28 sideband bits to move elsewhere
   * - Total of the proposals
     - 394,176
     - 6,766,016 bits left

The proposals leave about 766 kbit over the target. The rest of the excess over the plan is in
the record cache beyond its data (353,792 bits: the 29-bit home of every line, where the plan
had 20 bits of tag, the set state, the merged requests and the miss fills) and in cro_flow (162,688 bits,
of which the dispatch queue takes 57,408 in macros for 28,336 bits and the found-record buffer
17,664 for 4,328 bits).
