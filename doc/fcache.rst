Record cache (cro_fcache)
=========================

cro_fcache holds 8,192 flow records in 2,048 sets of four ways and writes them back to their
homes only when they are replaced. A lookup that finds its record goes on to cro_tcpst with it. A
lookup that misses leaves the pipeline into one of 64 miss entries, where later requests of the
same record wait with it, and comes back through cro_flow once the table engine has answered. A
miss therefore never holds up a hit. The rules of the miss, fill, rehome and pin protocol are
those of :doc:`model`.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 22 52

   * - Port
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous active-low reset
   * - ``cfg``
     - ``cfg_t``
     - ``midstream_pickup`` and ``base_flow_table`` are read
   * - ``now``
     - ``time_t``
     - Current tick, passed to cro_tcpst with every request
   * - ``lookup``
     - ``cro_lookup_if.fcache``
     - Requests from cro_flow, diverts and replays to it
   * - ``pipe``
     - ``cro_pipe_if.fcache``
     - Side band to cro_flow: replay marking and credit, rehome set, the lookup outcome, way
       and ``tcpst_fresh`` of each cro_tcpst request, dispatch space and handle room, see
       :doc:`flow`
   * - ``table_port``
     - ``cro_table_if.fcache``
     - Misses, fills, rehomes, pin releases and stash write-backs. ``claim_release`` is tied
       low, because the engine writes created records through itself.
   * - ``tcpst_in_valid``, ``tcpst_in_data``
     - out
     - Request to cro_tcpst
   * - ``writeback``
     - ``cro_wb_if.fcache``
     - Record write-back after cro_tcpst
   * - ``mem_wr``
     - ``cro_mem_wr_if.client``
     - ``CLIENT_FCACHE``: write-backs of replaced lines to the flow table
   * - ``mem_rd``
     - ``cro_mem_rd_if.client``
     - Not used, tied off
   * - ``stat``
     - ``cro_stat_if.source``
     - Index 0 counts hits, index 1 misses (a fetch started or joined)

Storage
-------

.. list-table::
   :header-rows: 1
   :widths: 30 26 44

   * - Structure
     - Size
     - Held in
   * - Record data
     - 8,192 x 512 bits
     - 8 single-port RAMs of 1,024 x 512 bits, one per way and set parity
   * - Home of each line
     - 8,192 x 29 bits
     - 4 RAMs of 2,048 x 29 bits, one per way, written without a read
   * - Valid, dirty and replacement state of each set
     - 2,048 x 10 bits
     - RAM, read with the homes and written back at the decision stage
   * - Pins
     - 9 entries of key, set and way or miss entry
     - Registers, one entry for each record a displacement chain may pin. No pin bit is kept
       per line.
   * - Write queues
     - 8 x 8 records and sets
     - Registers, one queue per data RAM
   * - Miss entries
     - 64
     - Key, buckets, set, state and queue pointers in registers, the arrived fill in a RAM of
       64 x 512 bits
   * - Merged requests
     - 128 x 274 bits
     - RAM, linked per miss entry
   * - Write-back buffer
     - 8 records with key and home
     - Registers
   * - Lines in use
     - 32 entries of set, way and three drop bits (deleted, ready to offer, waiting for an unpin)
     - Registers

The tag of a line is its home (``home_t``), which is unique to a record. A lookup takes as
candidates the valid ways whose home bucket is one of its two buckets, and every way whose home is
a stash slot. It reads the data of all candidates in the same cycle, because each way has its own
RAMs, and the key in the record decides the hit. The home therefore serves as a partial tag of
about 20 bits without a tag field of its own.

A line is marked dirty at the decision stage that sends a request to cro_tcpst with it, not when
its write-back arrives. Every such request writes its line back, and a line in use is never
replaced, so the bit is set early but never wrongly. The dirty bits then change only at the
decision stage, like the valid bits, and share their RAM word. A line is pinned exactly while the
pin list holds its set and way, and the list is searched with the set of the operation at T.

Registers and RAMs
~~~~~~~~~~~~~~~~~~

The RAM wrappers place an array of more than 4,096 bits in a PDK macro when the design is built
with ``CRO_RAM_MACROS``, and keep smaller arrays in flops. These structures stay in registers:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Structure
     - Reason
   * - Write queues
     - A queue takes up to two writes a cycle, and the read of its data RAM takes the newest
       queued write of the line from any entry. Split by slot parity into two single-write
       halves it would give arrays of 4 x 512 bits, which the wrapper keeps in flops, so nothing
       would move into a macro.
   * - Write-back buffer
     - Its 8 records make 4,096 bits, which the wrapper would keep in flops. The keys are
       compared at D with every lookup, and a record is read in the same cycle by that search
       and by the offered write-back.
   * - Miss-entry keys
     - Every lookup compares its key with all 64 keys at T. The key of an entry is also read
       in the same cycle by the miss request, the replay and the install. A short signature in
       registers with the keys in a RAM leaves two entries of one signature to be told apart
       by a second read, and an allocation cannot be refused, because the lookup credit has
       already promised the entry.

The flop bits below were counted by ``python3 syn/flops.py u_fcache u_flow``. It elaborates
``cro_tre`` as ``syn/synth.sh`` does for its macro count, with ``CRO_RAM_MACROS`` defined, and
adds up the width of every flip-flop and the size of every array left in flops in the instance
and its children. Arrays that a RAM wrapper keeps in flops are included. The first column is the
tree with the dirty and pin bits in registers, a pin bit in every miss entry and a pin list of 4
entries.

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Instance
     - Flop bits before
     - Flop bits after
   * - ``u_fcache.u_tags`` (dirty and pin bits)
     - 16,428
     - 54
   * - ``u_fcache.u_pins`` (pin list, 4 to 9 entries)
     - 728
     - 1,638
   * - ``u_fcache.u_data`` (write queues)
     - 33,633
     - 33,633
   * - ``u_fcache.u_wb`` (write-back buffer)
     - 5,632
     - 5,632
   * - ``u_fcache.u_miss`` (miss entries, 10,304 of them keys)
     - 20,687
     - 20,623
   * - ``u_fcache`` in all
     - 84,043
     - 68,512
   * - ``u_flow.u_table`` (10,304 of them stash keys)
     - 16,115
     - 16,123
   * - ``u_flow`` in all
     - 50,614
     - 50,614

The dirty bits take 4 bits of each word of the set-state RAM, whose macros come to 285,696 bits
against 278,528 for the valid bits and pointers alone.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - Admission
     - Takes one operation: a held rehome, then a drop, then an install, then a lookup
   * - A
     - Holds the admitted operation, whose set is the read address of the home and set-state
       RAMs
   * - T
     - Receives valid, dirty and the replacement pointer with the homes, and searches the
       pin list, the miss entries and the lines in use. Chooses the
       candidates of a lookup, the line of a rehome or the victim of an install, and reads
       their data.
   * - C
     - Forwards queued writes into the data read and compares the keys
   * - D
     - Decides and acts (tables below)
   * - E
     - Request to cro_tcpst, divert to cro_flow, write of the homes and set state

The stages are split over these modules:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Work
   * - ``cro_fcache_admit``
     - Admission and the held rehome
   * - ``cro_fcache_tags``
     - Home RAMs, line state, and the choice of the ways to read or the victim at T
   * - ``cro_fcache_data``
     - Data RAMs and their write queues
   * - ``cro_fcache_decide``
     - The decision at D, the rehome acknowledgement and the hit and miss counts
   * - ``cro_fcache_miss``, ``cro_fcache_wb``, ``cro_fcache_pins``, ``cro_fcache_inflight``
     - Miss entries, write-back buffer, pins, lines in use
   * - ``cro_fcache``
     - Stage registers and the connections between the above

The address, enables and data of the home and set-state RAMs drive every macro of those arrays,
so both ends of these RAMs work from registers. An operation reads them from stage A, a cycle
after its admission. The homes and set state decided at D are written in the following cycle
(E). The RAMs take that write's address and data a cycle ahead of the enable (``WRITE_AHEAD`` of
``cro_ram_1r1w``) and register them, and each macro decodes the write lane of the folded words
into its own register. An operation is admitted only when no operation of the same set is in
stages A, T, C or D. A write at E then lands before the read of the new operation, so changes to
one set never overlap, and the set state read at A is still current when the operation writes it
back. After reset the valid bits and replacement pointers are cleared one set a cycle, and no
operation is admitted for the 2,048 cycles this takes and one more for its last write. An operation also needs more free write-back entries than
operations in the pipeline plus one, no write queue at three or more entries, and, for a lookup,
room in the dispatch queue for every lookup in the pipeline.

Lookups
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Case at stage D
     - Action
   * - Replay, outcome found or created
     - To cro_tcpst with the line's record and the outcome it carries. The miss entry's head
       is removed.
   * - Replay, outcome absent or refused
     - To cro_tcpst with an empty record. The head is removed. A refusal whose fill left
       ``home.in_stash`` clear was made for want of a handle and is sent with ``tcpst_fresh``.
   * - Active miss entry for the key
     - The request joins the entry's queue and is diverted
   * - Hit, record valid
     - To cro_tcpst with ``LOOKUP_FOUND``
   * - Hit, record deleted
     - A request that may create is sent with ``LOOKUP_CREATED`` and a record of its key
       only, created again in the line, which keeps its home. Its flow ID is taken at
       dispatch. Without ``handle_room`` it gets ``LOOKUP_REFUSED`` with ``tcpst_fresh``. A
       request that may not create gets ``LOOKUP_ABSENT``. A replay carrying ``LOOKUP_FOUND``
       whose line was deleted by the request ahead of it is handled in the same way, because
       cro_tcpst takes every found record as live.
   * - Miss
     - A miss entry is taken and the request diverted. If the write-back buffer holds the key,
       the entry waits until that write-back has been issued, and then sends its miss.

A request may create when it is a port or frag packet and either is a SYN without ACK or
``midstream_pickup`` is set. An entry's miss carries this for the request at the head of its
queue.

Every request sent to cro_tcpst with a line is entered in the list of lines in use, and its
write-back from dispatch removes the entry of the written set and way, unless it deletes the
record (`Install and write-back`_). Dispatch completes requests
that wait for cro_seg out of order, so write-backs may come in any order. The write-back queues
the line's data. The line was marked dirty when the request was sent.

Miss entries
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - State
     - Meaning
   * - WBWAIT
     - The key's record waits in the write-back buffer. The entry sends its miss when that
       entry leaves the buffer.
   * - LOOKUP
     - The miss is sent or waits to be sent. The engine's fill is written into the fill RAM.
   * - FILLED
     - A found or created record waits for a line
   * - REPLAY
     - The line is installed, the requests are replayed
   * - NOREC
     - The record is absent or refused. Requests are replayed with that outcome until one
       that may create reaches the head, which sends a new miss.

Merged requests are replayed one every three cycles, oldest first. The first after a fill carries
the fill's outcome, later ones ``LOOKUP_FOUND`` (REPLAY) or ``LOOKUP_ABSENT`` (NOREC). An entry
is freed when its queue is empty, at the decision stage of its last replay. While an entry is in
REPLAY its line cannot be replaced.

A port request waits as its source, port and slot, and cro_flow reads its descriptor again when
it is replayed. A control request keeps its ``ctl_req_t``.

Install and write-back
~~~~~~~~~~~~~~~~~~~~~~

The miss entries offer the next install from registers. The entry is chosen a cycle ahead,
together with the choice that leaves the offered entry out, which is kept when admission takes the
offer. An install is therefore offered no earlier than the second cycle after its fill.

Each set fills and replaces its ways in turn. It keeps a 2-bit pointer past its last installed
way, which starts at bits 2:1 of the set number so that the sets spread over the RAMs. An install
takes the first way from the pointer on that is empty, or that is not pinned, not in use and not
held by a replaying miss entry. A dirty victim goes to the
write-back buffer with its home. If no way can be taken the install is tried again 16 cycles
later. The installed line is clean and is pinned if a rehome reached the fill before the install.

The write-back buffer sends one entry at a time: a DRAM home as a 64-byte write to
``base_flow_table`` + 256 x bucket + 64 x way, a stash home through ``stash_wb``. An entry that is
offered stays offered until it is taken.

A deleted line is evicted as soon as dispatch writes back its deletion, so that the invalid
record reaches its home at once and frees its way or stash slot. The deletion's entry in the list
of lines in use is kept, marked for a drop, until a drop operation for its set and way has passed
stage T. At stage D the drop evicts the line like an install would, when the line is still valid
and not pinned, not in use and not held by a replaying miss entry, and its record is still
deleted. Otherwise it does nothing, and the line keeps its home. A line that was held by a
replaying miss entry is evicted at the decision stage of the entry's last replay instead, when
that replay finds the record deleted and does not create it again. No lookup is admitted while
an entry waits for its drop, so the list of lines in use cannot overflow and the next request of
the flow meets the line already evicted.

A drop that finds its line pinned at stage T keeps its entry and is offered again after the next
``unpin``. The line of a record that a displacement chain has moved is pinned until the chain
ends, and an eviction before then could reach DRAM ahead of the engine's write of the moved
record. The entry still waits for its drop, so lookups and new misses wait for the end of the
chain.

A new miss is not offered while a deletion is on its way to its home, that is while a deletion
is written back, an entry waits for its drop, a drop is in stages A to D or the write-back
buffer holds an invalid record. The hold is taken from a register, so it starts in the cycle
after the deletion's write-back and ends a cycle after the last of these. The engine's bucket
reads for a later miss therefore follow the write of the invalid record in cro_mem, and its
stash search follows the freed slot. A miss that is already offered stays offered. The
displacement engine is not held, and an attempt that reads the bucket in that time finds the way
still in use.

Data RAM conflicts
~~~~~~~~~~~~~~~~~~

A data RAM is single-ported. Writes (record write-backs and installs, up to two a cycle) wait in
the RAM's queue and are written in cycles in which the RAM is not read. A read returns the newest
queued write of its line instead of the RAM contents. That entry is chosen in the read cycle,
counting the writes queued in the same cycle, and registered, so that only one mux follows the RAM
output. When a queue reaches three entries no operation is admitted and the operation at A waits
there, reading the tags again every cycle, which frees the RAM within two cycles. The operations
already past A can then add at most five writes to the queue before it drains, so a queue of eight
never overflows. Without the wait the reads would go on a cycle longer and the bound would be seven
writes. With a threshold of two entries, stage A lowered ``sustained_hits``
(``dv/tests/unit/lookup/test_lookup.py::test_lookup``) to 0.941 requests a cycle from both ports,
below its 0.95, with or without the wait, because cycles with a queue at two entries became about
four times as frequent in that test. The cause of that change has not been found. Splitting each
way by set parity makes a read and a write meet in one RAM in about one cycle in eight, and hits
are then served at one per cycle.

Rehome and pins
~~~~~~~~~~~~~~~

A rehome is held in a register and admitted as an operation once the write-back buffer offers
nothing. While it is in the pipeline the buffer starts no new write-back.

.. list-table::
   :header-rows: 1
   :widths: 34 36 30

   * - Record held in
     - Action
     - Acknowledgement
   * - A line, record valid
     - Home set to the new slot, line pinned
     - Cached, with the record
   * - A line, record deleted
     - None
     - Cached, with the invalid record (refused)
   * - Write-back buffer, record valid
     - Entry removed
     - Cached, with the record
   * - Write-back buffer, record deleted
     - None
     - Cached, with the invalid record (refused)
   * - Miss entry with an arrived fill
     - Home set to the new slot, pin passed to the line at install
     - Cached, with the fill record
   * - Nowhere
     - None
     - Not cached

A pinned line still serves requests and may become dirty, but it is not replaced. ``unpin`` names
a key, and its entry leaves the pin list, which unpins its line or miss entry in the same cycle.
An unpin in the cycle of the install that passes the pin to the line leaves the line unpinned.

Checks
------

``cro_fcache_chk`` asserts that no lookup is taken in reset, that replays, misses and stash
write-backs hold until taken, that a replay with a record finds its line, that every record sent
to cro_tcpst as found is valid, that an install or a drop never takes a pinned line or a line in use,
that a pin is never added to a full pin list, that the operations in stages A to D name different
sets, and that the offered install still needs its install. ``cro_fcache_data_chk`` asserts that
no write queue holds more than its eight entries. ``cro_fcache_inflight_chk`` asserts that a line is never in use by two requests, that every write-back finds a line in use, and that the list of
lines in use never overflows.
