Design
======

Cromer-TRE receives two 100GbE packet streams and forwards every packet, unchanged, on a
pass-through stream of the same port with its flow ID and a reason code. The payload of every
tracked TCP direction is delivered to the scanner as one in-order byte stream, however the sender
split, reordered or overlapped it. Flow records, out-of-order payload, segment arrays and scanner
contexts are held in DRAM behind two AXI4 manager ports. The block runs on one clock, ``clk``, at
384 MHz.

The ports, registers, ordering rules and DRAM map are specified in :doc:`interface`. Each unit has
a chapter of its own (:doc:`parse`, :doc:`flow`, :doc:`fcache`, :doc:`tcpst`, :doc:`emit`,
:doc:`mem`, :doc:`csr`), and the flow-record protocol is described with its model-checking results
in :doc:`model`.

Data path
---------

.. code-block:: text

    s0_rx --> cro_parse[0] --ring--> m0_pt                      cro_csr <--> s_csr, irq
    s1_rx --> cro_parse[1] --ring--> m1_pt
                 | descriptors   ^ verdicts
                 v               |
    cro_frag --> cro_flow --> cro_fcache --> cro_tcpst --> dispatch --> cro_seg --> cro_buf
    cro_age  -->  arbiter,     record cache,   tcp state,     |
    cro_emit -->  hash, hazard miss entries    windows        v
                                                 cro_emit lane 0 / 1 --> m0_scan / m1_scan
    every DRAM access --> cro_mem --> m0_axi / m1_axi

Each ingress port writes every beat into its packet ring while the parser extracts the headers
and folds the checksums. After the last beat the parser issues one descriptor to the lookup
pipeline, or, for a packet that does not take part in reassembly, gives the verdict itself. The
lookup pipeline reads the flow record, runs the TCP checks, decides what happens to the payload
and writes the record back. The verdict returns to the ring, which reads the packet out once,
sending it to pass-through and its payload to one of three places: the scanner lane (cut-through),
the store engine, or nowhere.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Function
     - State held
   * - cro_parse (one per port)
     - Header parse, checksums, IPv6 address digest, overlap-policy lookup, packet ring, slot
       table, verdict-order read-out, pass-through
     - Ring, slot table
   * - cro_flow
     - Request arbiter, keyed bucket hashes, same-flow hazard table, cuckoo table engine with
       stash, flow-handle allocator
     - Hazard table, stash, bucket claims and locks
   * - cro_fcache
     - 8K-record 4-way write-back cache with 64 merging miss entries
     - Tags, records, miss entries
   * - cro_tcpst
     - Pipelined function of record, request, time and configuration
     - None
   * - cro_seg
     - Segment arrays, the five hole-filling cases, overlap policy and compare, store engine,
       drain ready lists
     - Segment-array cache, store plans, ready FIFOs
   * - cro_buf
     - Block and segment-array allocation, quotas, pressure
     - Pointer caches, counters
   * - cro_emit
     - Two scanner lanes, cut-through and drain delivery, context or replay slots
     - Lane FIFOs, drain slots, context cache
   * - cro_frag
     - IPv4 and IPv6 fragment reassembly in the block pool
     - Fragment tags, descriptor free list
   * - cro_age
     - Time base, timeouts, background sweep, pressure flush
     - Largest-flow table
   * - cro_mem
     - Two AXI4 managers, client arbitration, per-block ordering, write coalescing
     - Pending writes, read tags
   * - cro_csr
     - AXI4-Lite registers, statistics counters, event queue, interrupt
     - Registers, counters, events

Units are connected through the SystemVerilog interfaces of ``rtl/pkg/cro_if.sv``. The types,
field widths and the flow-record layout are defined once in ``rtl/pkg/cro_pkg.sv``. Shared blocks
(RAM wrappers, FIFOs, skid buffers, arbiters, the reset synchronizer and the free-stack engine)
are placed in ``rtl/common``. Every RAM is a one-port or one-read one-write wrapper, so synthesis
can map it to a macro.

Flow record
-----------

A flow is identified by its canonical key. The two endpoints are ordered, so both directions of a
connection produce the same key, and a direction bit tells which endpoint sent the packet. IPv4
addresses are kept exactly. An IPv6 address pair is replaced by a 128-bit keyed Toeplitz digest,
because the two addresses do not fit a 64-byte record beside the TCP state of two directions. The
digest key is a register, so an attacker who cannot read it cannot construct colliding pairs.

The record is one 512-bit DRAM word. It holds the key, the 32-bit flow ID (a 10-bit generation and
a 22-bit handle), the last-seen time, and per direction the next expected sequence number, the
ISN, the advertised window and scale, the timestamp state, the TCP state, the lane, the
segment-array pointer and the context-slot state. Direction 0 is the initiator's direction. The
layout is fixed in ``cro_pkg`` and its fit is checked at elaboration by ``cro_pkg_check``.

Lookup pipeline
---------------

The pipeline accepts one request per cycle. Both ports need 0.766 requests per cycle at 65-byte
frames, and the remainder serves reassembled datagrams, drain-done reports, aging probes and
flushes. Requests from units other than the ports come from bounded request slots that the
arbiter polls, so a full pipeline can never block them in a FIFO.

Per-flow order is kept at the fcache lookup stage. A flow with a request between the fcache data
read and its record write-back is held in the hazard table, and a later request of that flow is
parked and re-presented after the write-back while other flows pass. A request for a record that
is being fetched joins its miss entry and is replayed in order after the fill. The protocol
between the cache, the table engine and cro_mem is described in :doc:`model`.

Scanner delivery
----------------

Each direction is bound to the lane of the port on which its first data packet arrived, so the
load of a lane follows the load of its port. In-order data of a direction with nothing buffered is
cut through from the ring to its lane. Out-of-order data is stored in 256-byte blocks and
delivered by a drain once the hole before it is filled. Each burst to the scanner starts either
with the direction's saved 64-byte scanner context or with a replay of its last delivered bytes.
