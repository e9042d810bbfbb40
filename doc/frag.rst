Fragment reassembly
===================

cro_frag collects the TCP fragments of both ports into datagrams of up to 9,216 bytes of IP
payload and offers each complete datagram to the lookup pipeline as one TCP segment whose payload
is already in DRAM. It holds up to 4,096 datagrams. Each open datagram has a 512-byte descriptor
in the fragment region of DRAM, found through tags on chip. Fragment payload is written by offset
into 256-byte pool blocks taken from cro_buf, and a complete datagram is handed on as a chain of
leaf index nodes that lists its blocks in stream order, so cro_seg can drain it or link it into a
segment array without copying it.

The unit handles one fragment at a time. The descriptors of up to four recently changed
datagrams are kept in a write-back cache on chip, so a fragment of one of them needs no DRAM
access for its descriptor. A fragment of another open datagram reads its descriptor (two 4-beat reads,
one DRAM round trip), and a fragment that opens a datagram needs no read. A descriptor is written
to DRAM (8 beats) only when it leaves the cache to make room for another, and a datagram that
completes or is discarded while cached is never written.

.. list-table:: Sources (``rtl/frag/frag.f``)
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Contents
   * - ``cro_frag``
     - State machine, the descriptor under work and the descriptor cache
   * - ``cro_frag_requests``
     - DRAM reads and writes, pool reservations, pops and frees, and the request of a complete
       datagram, decoded from the state
   * - ``cro_frag_check``
     - Fragment geometry, the checks, completion and the TCP checksum
   * - ``cro_frag_tags``, ``cro_frag_hash``
     - Tag tables, stash, free list and timeout sweep, and the Toeplitz hash of the key
   * - ``cro_frag_write``, ``cro_frag_leaf``
     - Payload placement in blocks, and the beats of the leaf nodes
   * - ``cro_frag_report``
     - Events and counter increments

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 24 56

   * - Port
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous active-low reset
   * - ``cfg``
     - ``cro_cfg_if.unit``
     - ``digest_key``, ``frag_timeout``, ``base_frag``, ``base_block_pool`` and
       ``base_link_table`` are read
   * - ``now``
     - in, ``time_t``
     - Current tick from the cro_age time base
   * - ``frag[2]``
     - ``cro_desc_if.frag``
     - Fragment descriptors of port 0 and port 1. The re-read side is driven idle.
   * - ``frag_pay[2]``
     - ``cro_pay_if.sink``
     - Fragment payload of port 0 and port 1
   * - ``frag_buf``
     - ``cro_buf_if.client``
     - Block and index-node reservations on the frag client port of cro_buf
   * - ``frag_free``
     - ``cro_free_if.source``
     - Blocks returned to cro_buf
   * - ``rd``, ``wr``
     - ``cro_mem_rd_if.client``, ``cro_mem_wr_if.client``
     - DRAM client ``CLIENT_FRAG``. Reads use tags 0 and 1, writes ask for no completion.
   * - ``req``
     - ``cro_req_if.source``
     - Request slot ``REQUEST_FRAG`` of the lookup arbiter, ``SOURCE_FRAG``
   * - ``req_desc``
     - out, ``desc_t``
     - Descriptor of the offered datagram, valid with ``req.valid``
   * - ``chain_return``
     - ``cro_free_if.pool``
     - First leaf (``ptr``) of a chain that the lookup did not store, to be freed
   * - ``event_out``
     - ``cro_event_if.source``
     - Event source ``EVENT_FRAG``
   * - ``stat``
     - ``cro_stat_if.source``, ``COUNT`` 11
     - Counter increments, see `Events and counters`_
   * - ``frag_used``
     - out, 13 bits
     - Open datagrams, ``status_t.frag_used``

Top-level connection
~~~~~~~~~~~~~~~~~~~~

cro_frag is instantiated in ``cro_tre`` as ``u_frag``, and both parsers are built with
``FRAG_PAYLOAD`` set.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - cro_frag port
     - Connection in cro_tre
   * - ``frag[p]``
     - ``frag_bus[p]``, the ``frag`` port of ``cro_parse`` instance p
   * - ``frag_pay[p]``
     - ``frag_pay_bus[p]``, the ``frag_pay`` port of ``cro_parse`` instance p
   * - ``frag_buf``, ``frag_free``
     - The ``frag_buf`` and ``frag_free`` ports of cro_buf
   * - ``rd``, ``wr``
     - The ``CLIENT_FRAG`` read and write ports of cro_mem
   * - ``req``, ``req_desc``
     - Request slot ``REQUEST_FRAG`` of cro_flow and its ``frag_desc`` input. The arbiter takes
       the packet fields of a ``SOURCE_FRAG`` request from ``req_desc`` and its chain from
       ``req.req.detail``.
   * - ``chain_return``
     - The ``chain_return`` port of cro_flow
   * - ``now``
     - The tick count of cro_age
   * - ``event_out``
     - Event source ``EVENT_FRAG`` of cro_csr
   * - ``stat``
     - ``cro_tre_stat`` maps increments 0 to 9 to ``STAT_FRAG_FRAGMENTS`` to
       ``STAT_FRAG_MALFORMED`` (indices 20 to 29) and adds increment 10 to
       ``STAT_REASON_TCP_CHECKSUM``
   * - ``frag_used``
     - ``status_t.frag_used``

Fragment hand-off
-----------------

The parser sends each TCP fragment's descriptor on the ``frag`` port (``valid``, ``ready``,
``desc``) when it is parsed, and the fragment's bytes on the ``frag_pay`` port (``valid``,
``ready``, ``data``, ``keep``, ``last``, ``meta``, a ``cro_pay_if``) when the frame is read
out of the ring. The payload is the IP packet from the first byte of its IP header
to the end of the IP packet, packed from byte 0, so the exact addresses are read from the first
beat. Descriptors and payloads of one port come in the same order.

.. list-table:: Payload metadata of a fragment
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Value
   * - ``offset[7:0]``
     - Bytes of IP headers, the fixed header and every extension header up to and including the
       fragment header
   * - ``offset[11:8]``
     - TCP data offset of a first fragment whose TCP header the parser could read, otherwise 0
   * - ``length``
     - Bytes in the stream
   * - ``plan``
     - Slot of the fragment, equal to ``desc.slot``
   * - Other fields
     - Zero

The descriptor carries the identification, offset, MF flag, the L4 byte sum (``frag.l4_sum``),
the payload length and, for a first fragment, the TCP header fields and the flow key with its
ports. cro_frag takes a descriptor only when the first payload beat of the same port is present,
and it holds that port's read-out until the payload has been taken. Pass-through of the fragment
is not affected.

Datagram table
--------------

A datagram is identified by its exact key: the address family, the source and destination
addresses (128 bits each, IPv4 zero-extended) and the 32-bit identification. Every fragment that
reaches cro_frag is TCP, so the protocol needs no field. The key (289 bits, taken from its most
significant bit) is hashed with ``DIGEST_KEY`` into a 64-bit Toeplitz hash, with the same bit
rule as the flow key hashes. Bits 63:55 select a row of table A, bits 47:39 a row of table B, and
bits 14:0 are the tag signature.

.. list-table::
   :header-rows: 1
   :widths: 24 18 58

   * - Store
     - Size
     - Contents
   * - Tables A and B
     - 2 x 512 x 5 ways
     - Valid, signature (15 bits), row in the other table (9 bits), descriptor index (12 bits)
       and opening stamp (14 bits), 51 bits a way and 255 bits a row, in two ``cro_ram_1rw``
   * - Stash
     - 16 entries
     - Valid, both rows, signature, descriptor index and opening stamp, in flops
   * - Free list
     - 4,096 x 12 bits
     - Freed descriptor indices, behind a bump pointer that hands out 0 to 4,095 first. The
       stack is kept in a ``cro_ram_1r1w`` of 820 words of five indices, and its partial top
       word in flops. A push that completes the top word writes it, and a pop that finds no
       partial word reads the word below.

The two tables hold 5,120 ways for 4,096 descriptors. A new datagram takes a free way in the
less occupied of its two rows, table A on a tie. When both rows are full, each of the ten
occupants is tried in turn and the first whose other row has a free way is moved there, freeing
its way for the new tag. When all ten fail the tag goes to the stash. A datagram is refused
(``EVENT_FRAG_TABLE_FULL``) when 4,096 are open or when the stash is full as well.

A lookup reads both rows. A way matches when it is valid, its signature equals the key's and
its row in the other table equals the key's row in that table, and a stash entry matches when
both rows and the signature are equal. A hit is confirmed against the exact key in the
descriptor once it has been read. If the key differs, the fragment belongs to a datagram that
collides with an open one in signature and both rows, and it is refused as if the table were
full. A way matches a foreign key with a probability of 2^-15 x 1/512, so at full occupancy
(ten ways read) this happens to about one new datagram in 1.7 million.

The tag rows are cleared in the 512 cycles after reset. Descriptors taken in that time wait.

Descriptor
----------

Descriptor i is 512 bytes at ``FRAG_BASE`` + 512i, written as 8 beats. Bit n of the descriptor is
bit n mod 512 of beat n / 512. Fields are in ``frag_desc_t`` of ``cro_frag_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Beats
     - Field
     - Contents
   * - 0, 1
     - ``head``
     - Exact key, flow key and direction of the first fragment, policy, TCP sequence and
       acknowledgement numbers, flags, window, window-scale and timestamp options, TCP header
       length, first-fragment and end-known flags, datagram length (end of the last fragment),
       highest end received, units received, the ones-complement sum of the L4 bytes and the
       opening tick
   * - 2 to 4
     - ``coverage``
     - 1,152 bits, bit u set when bytes 8u to 8u + 7 of the IP payload have been received
   * - 5 to 7
     - ``blocks``
     - 36 entries of 32 bits (valid and block number). Entry b holds IP payload bytes 256b to
       256b + 255.

A new datagram's descriptor starts from zero in the unit and reaches DRAM only when it is evicted
from the cache. A descriptor is read from DRAM only when its tag is found and the cache does not
hold it, which means it was evicted before, so a reused index is never read before it has been
written.

Descriptor cache
~~~~~~~~~~~~~~~~

The cache has four entries, each a whole descriptor (4,096 bits) with its index, held in flops.
It is searched by descriptor index once a tag has been found, for a fragment and for the timeout
sweep alike. A hit copies the entry into the descriptor under work. After an accepted fragment
that does not complete its datagram, the descriptor is stored back into the entry it came from,
or else into a free entry, or else into the entry named by a round-robin pointer, whose
descriptor is first written to DRAM. A dropped fragment leaves the entry as it was. When a
datagram is released (offered, discarded or expired) its entry is invalidated without a write.

Fragment handling
-----------------

The checks below are applied in order to every fragment, and the first that fails decides. A
fragment that passes is accepted. For a new datagram the table is searched only after these
checks pass, so a dropped fragment never opens a datagram.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Check
     - Outcome
     - Event and counter
   * - Payload length 0, or MF set and a length that is not a multiple of 8
     - Dropped, datagram kept
     - None, ``STAT_FRAG_MALFORMED``
   * - Offset 0 and a payload shorter than 20 bytes, or than the TCP header it announces, or a
       TCP header the parser could not read
     - Dropped, datagram kept
     - ``EVENT_FRAG_TINY``, ``STAT_FRAG_TINY``
   * - The fragment ends beyond 9,216 bytes
     - Dropped, and an open datagram is discarded with its blocks
     - ``EVENT_FRAG_OVERSIZE``, ``STAT_FRAG_OVERSIZE``
   * - Any coverage unit of the fragment is already set, an exact duplicate (of the last
       fragment too) included
     - Dropped, datagram kept
     - ``EVENT_FRAG_OVERLAP``, ``STAT_FRAG_OVERLAPS``
   * - A second last fragment (MF clear while the end is known), a fragment ending beyond the
       known end, or a last fragment ending before bytes already received
     - Dropped, datagram kept
     - ``EVENT_FRAG_OVERLAP``, ``STAT_FRAG_SECOND_LAST``
   * - A new datagram finds no tag or descriptor
     - Dropped
     - ``EVENT_FRAG_TABLE_FULL``, ``STAT_FRAG_TABLE_FULL``
   * - The blocks the fragment needs are refused by cro_buf
     - Dropped, datagram kept, a new datagram is not opened
     - ``EVENT_POOL_EMPTY`` (detail 0) from cro_buf once per run-out, ``STAT_FRAG_POOL_EMPTY``

A fragment that arrives after its datagram was offered or discarded finds no tag and opens a new
datagram. Unless that one completes in turn, it expires by the timeout.

An accepted fragment reserves the blocks of its byte range that the datagram does not hold yet
(at most 37, one reservation), writes its bytes into them at their IP payload offset, sets its
coverage units, adds its L4 sum to the datagram's sum and, for offset 0, stores the TCP header
fields. Each DRAM write covers one 64-byte beat of one block with byte strobes for the
fragment's bytes only, so fragments sharing a beat do not disturb each other.

Completion and the request
--------------------------

A datagram is complete when its end is known and its units received equal its length in units.
Because fragment offsets are multiples of 8, the fragment sums add. The datagram passes its TCP
checksum when the sum of the fragment sums, the address words, the protocol 6 and the datagram
length folds to 0xFFFF. A failing datagram is discarded with its blocks and counted on
increment 10 (``STAT_REASON_TCP_CHECKSUM`` at the top).

A passing datagram with TCP payload reserves one leaf node (two above 31 blocks), writes the
leaves to the link table and offers the request. Leaf entry j lists block j. The first entry
starts at the end of the TCP header (``first`` is the header length), every other entry at byte
0, and the last one ends at the datagram's end. ``span_offset`` counts from the first payload byte
of the leaf. A datagram without TCP payload offers the request with no chain and frees its
blocks. The descriptor and its tag are released after the request has been taken.

.. list-table:: Request of a reassembled datagram
   :header-rows: 1
   :widths: 26 74

   * - Field
     - Value
   * - ``req.source``
     - ``SOURCE_FRAG``
   * - ``req.key``, ``req.dir``
     - Flow key and direction of the first fragment
   * - ``req.seq``
     - Sequence number of the first fragment's TCP header
   * - ``req.flow_id``
     - 0
   * - ``req.detail[20:0]``
     - First leaf node (``frag_detail_t.leaf``)
   * - ``req.detail[21]``
     - The chain is valid, the datagram has TCP payload
   * - ``req.detail[27:22]``
     - Blocks listed in the chain, 1 to 36
   * - ``req.detail[31:28]``
     - Zero
   * - ``req_desc``
     - ``port`` of the completing fragment, ``slot`` 0, ``key``, ``dir``, ``seq``, ``ack``,
       ``flags``, ``window``, option fields and ``policy`` of the first fragment,
       ``payload_len`` the TCP payload bytes, ``payload_start`` 0, ``frag.is_fragment`` 1,
       ``frag.ident``, and ``frag.l4_sum`` the L4 sum of the datagram

The blocks and leaves of an offered chain belong to the receiver from the handshake on. A
datagram that the lookup does not store (no flow, a full table, a reset flow, old data, outside
the window, PAWS, or a link that cro_seg refuses) has its chain returned to cro_frag. Dispatch
queues the first leaf of every ``SOURCE_FRAG`` request with a chain whose result is not
``ACTION_STORE`` from cro_seg, four deep, and sends it on ``chain_return``. cro_frag takes a
returned chain while idle, ahead of fragments, reads each leaf (one 4-beat read into the
descriptor register), frees its blocks and then the leaf through ``frag_free``, and follows the
leaf's next pointer. A
complete datagram whose leaf nodes cro_buf refuses is discarded with its blocks and counted in
``STAT_FRAG_POOL_EMPTY``, and cro_buf raises ``EVENT_POOL_EMPTY`` with detail 1 once per run-out.

cro_flow keeps ``req_desc`` in one of four registers from the handshake until the request leaves
cro_tcpst, because a parked or replayed request is rebuilt without its descriptor. cro_tcpst classes the datagram as a packet of its flow but never cuts it through. Its
in-order, partly old or future payload becomes ``ACTION_STORE`` with the segment operation
``SEG_DATAGRAM``, which is to drain the chain in order or link it into the direction's segment
array without a copy, under internal rule 6 where it overlaps buffered bytes. No verdict or
pass-through frame belongs to a datagram. It is counted once in the ``STAT_REASON_*`` counters,
under the reason of its lookup or the one cro_seg returns for it, and never under
``REASON_OTHER_LANE``, because it is stored whatever port it completed on.

A datagram whose lookup recreates an expired or closed flow that held no segment and no open
stream, typically a SYN with data on a half-open flow, is stored for the new flow, which takes the
next generation of the old flow's handle (:doc:`flow`, Flow IDs). Its payload starts at stream
offset 0. A FIN carried by a datagram ends its direction as a FIN in a frame does, also when all
of the datagram's bytes are old. When no frame could carry it, cro_seg ends the stream without
one (:doc:`seg`, Reassembled datagrams).

Timeouts
--------

A datagram is opened at the tick ``now`` of the cycle in which the fragment that opens it is
judged, a few cycles after cro_frag has taken its descriptor. The descriptor keeps this opening
tick whole (24 bits), and the tag keeps bits 23:10 of it as the opening stamp. A tag is due when
bits 23:10 of ``now`` are at least ``FRAG_TIMEOUT`` bits 23:10 ahead of its stamp, modulo 2^14.
A datagram has expired when ``now`` is more than ``FRAG_TIMEOUT`` ticks past its opening tick,
modulo 2^24. A ``FRAG_TIMEOUT`` of 0 disables the timeout.

cro_frag sweeps its own table one way at a time: the ways of the 512 rows of table A, those of the
512 rows of table B and the 16 stash entries, then from the start again. The sweep takes one step
after every fragment and runs on while no fragment waits, so fragment traffic cannot hold it off.
A step reads one row and looks at its ways from the first one not yet visited. The first due way
found has its descriptor taken from the cache or read back, and the next step starts at the way
after it. When no way is due, the next step reads the next row. A datagram that has expired has
its blocks freed and its tag and descriptor released, with ``EVENT_FRAG_TIMEOUT`` and
``STAT_FRAG_TIMEOUTS``. A due datagram that has not expired is left as it is.

The timeout holds to one tick and one sweep pass. A datagram is discarded no earlier than
``FRAG_TIMEOUT`` ticks after its opening tick and no later than one tick and one pass of the sweep
after that, provided it is less than 2^24 - 1,024 ticks old. This holds because the stamps of
ticks t and t + a differ by at least a / 1,024 rounded down, so an expired datagram is always
due. A datagram is also due, and costs a descriptor fetch on each pass, in about the
last 2,048 ticks before it expires. With ``FRAG_TIMEOUT`` below 1,024 every open datagram is due
on every pass.

A step takes four cycles, and each due datagram adds its descriptor fetch and, when it has
expired, its block frees, so an idle table with no due datagram is swept in about 4,200 cycles.
Under fragment traffic one fragment can be handled between any two steps. The cro_age sweep does
not visit fragments.

Events and counters
-------------------

Fragment events carry flow ID 0 and direction 0, the identification in ``seq`` and the
fragment fields in ``detail`` (offset in units in bits 12:0, length in units rounded up in bits
23:13, MF in bit 24). The timeout event has detail 0. A reservation of cro_frag that cro_buf
refuses raises ``EVENT_POOL_EMPTY`` from cro_buf (once per run-out, the arm shared with the
segment stores) with flow ID 0, direction 0, the identification in ``seq`` and detail 0 for
blocks or 1 for leaf nodes.

.. list-table::
   :header-rows: 1
   :widths: 12 30 58

   * - Increment
     - Register index
     - Counts
   * - 0
     - 20, ``STAT_FRAG_FRAGMENTS``
     - Fragments taken from either port, whatever their outcome
   * - 1
     - 21, ``STAT_FRAG_DATAGRAMS``
     - Datagrams offered on the request slot
   * - 2 to 9
     - 22 to 29
     - Overlaps, tiny first fragments, oversize fragments, timeouts, table-full refusals, pool
       refusals (fragments and leaf nodes), second last fragments and malformed fragments
   * - 10
     - 4, ``STAT_REASON_TCP_CHECKSUM``
     - Datagrams discarded for their checksum

Reset
-----

Reset clears the state machines, the stash, the free list pointers and every valid, and the tag
rows are cleared after it. Fragments and datagrams in flight are lost and nothing in the fragment
region is read before it has been written again. While ``rst_n`` is low the tag tables and the
free list are not accessed and no request leaves the unit, because the state registers hold
random values until the first clock edge in reset.

Limits
------

* The unit handles one fragment at a time, so the fragment rate is far below line rate even when
  every descriptor is cached (see `Fragment rate`_). Fragments of different datagrams are not
  handled in parallel. A port whose read-out reaches a fragment waits until cro_frag takes its
  payload.
* A fragment whose descriptor is not cached waits one DRAM round trip for it, and a store into
  a full cache first writes the evicted descriptor (8 beats). Traffic that interleaves more than
  four open datagrams misses the cache.
* At most four reassembled datagrams are in the lookup pipeline at a time. cro_frag waits with
  the next one in ``S_OFFER``, and the fragment read-outs of both ports wait behind it.
* cro_seg stores a datagram by reading its chain into the store engine and writing the bytes to
  blocks of its own plan, then frees the chain (:doc:`seg`, Reassembled datagrams). The chain is
  not linked into the segment array as described above.
* A datagram whose lookup deletes an old flow that holds segments or an open stream, before it
  recreates the flow, is not stored, against internal rule 5 (:doc:`interface`). The request
  has one segment operation, which is the deletion, so the chain is returned and the sender has
  to send the bytes again (``test_top_frag.py::test_frag_recreate_expired`` and
  ``test_frag_recreate_reset``, expected failures).
* The descriptor under work (4,096 bits), the four cache entries (16,384 bits and their
  indices) and the range mask (1,152 bits) are held in flops.
* The tags and the free list take 315,392 bits of macros by ``make sram`` (two tables of two
  ``fakeram7_256x256`` and a free list of thirteen ``fakeregfile_64x64``), against about 200 kbit
  planned. They hold 310,320 bits (2 x 512 x 5 ways of 51 bits and 820 words of 60 bits), and
  the 16 stash entries of 60 bits are in flops. Before the opening tick was cut to a 14-bit
  stamp and the free list packed five indices to a word, they took 393,216 bits. The macros are
  filled by rows of 256 bits, so the plan would need ways of about 30 bits, which leaves no room
  for the descriptor index, the other row and a signature of useful width.

Verification
------------

The testbench ``tb_cro_frag`` connects cro_frag to the real cro_buf. The cocotb bench
(``dv/tests/unit/frag``) serves the three DRAM clients from one memory model with a 120-cycle
latency and random ready, builds the fragments with scapy (``fragment`` and ``fragment6``),
turns them into descriptors and payload streams with the parse model, and predicts every outcome
with ``FragmentTable`` (``dv/model/cro_model/fragments.py``). Each reassembled datagram is read
back from the memory model through its leaf chain and compared with scapy's ``defragment`` or
``defragment6`` of the accepted fragments. ``cro_frag_chk`` and ``cro_frag_tags_chk`` are bound
in every run. They check the request slot, reservation, free and DRAM handshakes, that a payload
belongs to its descriptor, that no accepted fragment overlaps, that coverage only grows until the
descriptor is released and matches its unit count, that the timeout sweep takes a step between
two fragments, that a descriptor is cached at most once and only while its datagram is held, and
that the free list never hands out a held index. Both are
also bound in the top-level build.

.. list-table::
   :header-rows: 1
   :widths: 30 52 18

   * - cocotb test
     - Checks
     - Result
   * - first_cycle_after_reset
     - A fragment presented in the first cycle after reset, waiting out the tag clear
     - pass
   * - orders_ipv4_ipv6
     - IPv4 and IPv6 datagrams of 60 to 3,000 bytes in order, reversed and shuffled, then 48
       datagrams interleaved over both ports with backpressure
     - pass
   * - drops_and_events
     - Exact duplicate, partial overlap, tiny first fragments, oversize datagram, duplicate last
       fragment, second last fragment, malformed length, a datagram failing its checksum,
       events, counters and returned blocks
     - pass
   * - timeout
     - 20 incomplete datagrams expire by the sweep, blocks and descriptors returned
     - pass
   * - timeout_under_traffic
     - 20 incomplete datagrams expire while both ports stay loaded with 800 two-fragment
       datagrams, 40-tick timeout of 64 cycles a tick, 40-cycle DRAM latency
     - pass
   * - chain_return
     - 24 datagrams of 100 to 9,000 bytes over both ports, every chain returned as the lookup
       returns an unstored one, blocks and nodes all free again (two-leaf chains included)
     - pass
   * - datagram_9216_in_8_byte_fragments
     - A 9,216-byte datagram as a 40-byte first fragment and 1,147 fragments of 8 bytes in
       random order over both ports
     - pass
   * - full_pool
     - 256 pool blocks run out, fragments dropped with the pool's event, no block lost
     - pass
   * - reset_mid_traffic
     - Reset under traffic on both ports, then new datagrams from the first cycle
     - pass
   * - stash_and_full_rows
     - 28 IPv4 datagrams whose keys share both rows (built from the kernel of the hash) and
       differ in signature, 10 in the rows and 16 in the stash, the last two refused with
       ``EVENT_FRAG_TABLE_FULL``, the 26 then completed
     - pass
   * - small_fragments_latency_40, small_fragments_latency_120
     - 300 two-fragment datagrams of 40 payload bytes, alternating over both ports, at a 40- and a
       120-cycle DRAM latency with the DRAM and the request slot always ready, every datagram
       checked
     - pass
   * - open_4096
     - 4,096 datagrams open at once, a 4,097th refused with ``EVENT_FRAG_TABLE_FULL``, then all
       completed
     - pass

``test_frag`` runs all but the last and ``test_frag_open_4096`` the last, both with seed 12345.

Fragment rate
~~~~~~~~~~~~~

The rate tests count the cycles from the first fragment offered to the last fragment taken, and
``test_frag`` writes the figure to ``results/frag.txt`` under the build folder. Both ports offer
their fragments back to back (frames of 74 bytes for IPv4 and 102 bytes for IPv6), and the two
fragments of a datagram follow each other on one port. No target is set for the fragment rate.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Design
     - 40-cycle DRAM
     - 120-cycle DRAM
     - Test
   * - One fragment at a time, descriptor read and written for every fragment
     - 0.0161 fragments a cycle (600 in 37,172 cycles)
     - 0.0098 fragments a cycle (600 in 61,078 cycles)
     - ``test_frag`` (small_fragments_latency_40, small_fragments_latency_120)
   * - One fragment at a time, four-entry descriptor cache (this tree)
     - 0.0296 fragments a cycle (600 in 20,293 cycles)
     - 0.0296 fragments a cycle (600 in 20,279 cycles)
     - ``test_frag`` (small_fragments_latency_40, small_fragments_latency_120)

The first row was measured with the same tests on the tree before the cache was added. Every
descriptor of the test is found in the cache, so the figure does not depend on the DRAM
latency. About 34 cycles a fragment remain for the hash, the tag lookup, the checks, the pool
reservation, the payload writes, the completion of every second fragment and one sweep position.
The row hash is modelled by ``frag_rows`` in ``fragments.py``. A displacement that succeeds is
reached only by the random keys of open_4096, and no test counts how often it happens.

The mutants of cro_frag are m027, m028, m029, m037 and m038 in ``dv/mutants/mutants.tsv``,
drawn with ``make mutants-draw UNIT=frag`` against ``unit/frag/test_frag.py::test_frag`` and
enabled in CI. All five are killed by that test (``dv/mutants/run.py --only m027 m028 m029 m037
m038``).

At the top level, ``test_bypass_reasons`` passes with its two fragments taken by cro_frag, and
``test_fragment_delivery`` and the tests of ``test_top_frag.py`` pass with the delivered bytes
checked against scapy's ``defragment`` and tshark (``test_frag_open_4096`` runs only under
``make measure``). ``test_frag_recreate_half_open`` sends a SYN with data as a datagram to an
expired half-open flow, and ``test_frag_fin_old_payload`` sends datagrams whose bytes were all
delivered before and whose FIN ends the client stream.
No formal proof or coverage run of cro_frag has been made. Its synthesis is in :doc:`synthesis`
(Units synthesized alone). The tree with the descriptor cache, before the tag tables took five
ways and the opening stamp, was synthesized alone once more (``make synth BLACKBOX="cro_parse
cro_flow cro_fcache cro_tcpst cro_emit cro_mem cro_csr cro_age cro_age_sweep cro_age_track cro_seg
cro_buf"``).

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Tree
     - Cells
     - Macros
     - Worst slack (ps)
     - Failing endpoints
   * - Free list in words of four, no descriptor cache
     - 122,141
     - 28
     - 259.5
     - 0 of 14,589
   * - Descriptor cache added
     - 220,687
     - 28
     - 358.6
     - 0 of 31,030

The cache adds about 98,500 cells, most of them the four 4,096-bit entries and their read and
write multiplexers. The worst path runs from the fragment descriptor register through the checks
into the state register. The tag change and the payload interface have not been synthesized.
