DRAM access unit (cro_mem)
==========================

cro_mem connects the 13 DRAM clients of the engine to the two 512-bit AXI4 manager
ports of the DDR5 controller. Each client has a read channel and a write channel.
Every address belongs to a 256-byte block, and every block is served by exactly one
AXI port, so the traffic of one block is ordered inside one port. Each port has its own
arbiters, read engine, pending-write table, write coalescer and write engine. A
response stage shared by both ports returns read data and write completions to the
clients.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Port
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous active-low reset.
   * - ``rd[13]``
     - ``cro_mem_rd_if.mem``
     - Read channel of each client, indexed by ``mem_client_e``.
   * - ``wr[13]``
     - ``cro_mem_wr_if.mem``
     - Write channel of each client, indexed by ``mem_client_e``.
   * - ``axi[2]``
     - ``cro_axi_if.manager``
     - AXI4 manager ports 0 and 1.
   * - ``stat_read_issued[p]``
     - out
     - One-cycle pulse for every AR handshake on port p.
   * - ``stat_write_issued[p]``
     - out
     - One-cycle pulse for every AW handshake on port p.
   * - ``stat_read_stall[p]``
     - out
     - Pulse for every cycle in which a read waits for port p and none is issued.
   * - ``stat_write_stall[p]``
     - out
     - Pulse for every cycle in which a write for port p is offered and the port's
       buffers cannot take it.
   * - ``stat_error[p]``
     - out, 2 bits
     - Number of error responses on port p (0 to 2). An R beat is an error response
       when ``rresp`` is not OKAY or ``rid`` is a write ID, and a B response is one when
       ``bresp`` is not OKAY or ``bid`` is a read ID.
   * - ``reads_in_flight[p]``
     - out
     - Read bursts issued on port p whose last beat has not yet reached its client
       (0 to 128).
   * - ``writes_in_flight[p]``
     - out
     - Write bursts opened on port p that have not yet received their B response
       (0 to 128).

The status outputs are registered and show the events of the previous cycle. A pulse
or an error count appears one cycle after the handshake it counts, and a burst leaves
``writes_in_flight`` one cycle after its B handshake. An R error and a B error of one
port in the same cycle give ``stat_error`` a value of 2.

Address mapping
---------------

The block number is ``addr[39:8]``. The port of an address is the XOR of all 32 bits of
its block number. AXI bursts use ``INCR``, 64-byte beats (``arsize`` and ``awsize`` of
6) and one to four beats that stay inside one block.

Read IDs run from 0 to 127 and are unique among the reads in flight on a port. Write
IDs run from 128 to 255. The low seven bits of a write ID are a fold of the block
number, the XOR of ``block[7:1]``, ``block[14:8]``, ``block[21:15]``, ``block[28:22]``
and ``block[31:29]``. Bit 0 of the block is left out because it is tied to the port
parity, and the fold would otherwise use only half of the IDs on each port. All writes
to one block therefore carry the same AXI ID.

Client arbitration
------------------

Each port has a read arbiter and a write arbiter over the 13 clients. A client's request
takes part only in the arbiter of its block's port. The grant goes by fixed priority in
``mem_client_e`` order, with ``CLIENT_FCACHE`` highest and ``CLIENT_SWEEP`` lowest.

Each requester has an age counter that counts the cycles in which it requests and is
not granted. When the counter reaches ``AGE_LIMIT`` (64) the requester is aged, and aged
requesters win over all others, again in fixed-priority order among themselves. The
counter clears on a grant and whenever the request is withdrawn or blocked. With every
client requesting on one port, no request waits longer than about ``AGE_LIMIT`` plus 13
grants, so the sweep and the free-stack clients keep moving under full load.

Read path
---------

A read request is accepted into a one-entry skid buffer per client, so ``req_ready`` of
a read channel is registered. The port number and write ID of the request are computed
on entry. A client can have one request waiting here, and it waits only for its own
port.

A waiting read is eligible when the pending-write table of its port shows no write in
flight for its write ID and the write input stage of the port does not hold a write with
that ID. The arbiter picks one eligible read per port per cycle. The read engine takes
the lowest free read ID, writes the client and tag into the read tag table and sends the
AR from a skid buffer. A port with all 128 read IDs in use issues no read until one is
returned.

R beats are captured in a skid buffer, then looked up in the tag table (one-cycle RAM)
and held in a beat register. The response stage sends each beat to its client with the
client's tag. When both ports hold a beat for the same client, the port that already
delivered part of a burst to that client keeps it until the last beat. Otherwise the
two ports take turns. The losing port holds its beat and deasserts ``rready``. The ID
returns to the free pool with the last beat of its burst.

The beats of a burst reach the client contiguous and in order only if the controller
returns each burst without interleaving other read IDs in between (a read data
interleaving depth of one). The checker asserts this on the AXI ports.

Write path
----------

Write requests are arbitrated straight from the client ports, so ``req_ready`` of a
write channel depends combinationally on ``req_valid`` and ``req_addr`` of that cycle.
One write beat per port per cycle is accepted, and only when every buffer downstream
has room for it. The accepted beat is registered in the write input stage and handed to
the coalescer in the next cycle.

The coalescer holds one open burst per port. Its last beat is kept in a register, and
the earlier beats are already in the write data buffer. An incoming beat is placed as
follows:

- a beat to the address of the held beat is merged into it byte by byte, the new bytes
  replacing the old ones where its strobes are set, and the strobes are ORed;
- a beat to the next 64-byte address of the same block is appended, and the held beat
  moves to the data buffer;
- any other beat closes the open burst and opens a new one.

An open burst with no incoming beat closes when it has waited ``COALESCE_WAIT`` (2)
cycles, when it reaches the last beat of its block, or at once when a read on its port
is waiting for a pending write. A closing burst pushes its held beat with ``wlast`` into
the data buffer and its address into the address buffer in the same cycle, so an AW
entry exists only once all data of its burst is buffered. W beats of a burst are sent
after its AW handshake. A stalled read path therefore never holds write data back, and
the data of one burst never waits for an address that has not been sent.

B responses are always accepted (``bready`` is high outside reset). Each response ends
one burst of its write ID in the pending-write table.

Write completions
-----------------

A beat accepted with ``req_ack`` set takes a completion entry on its port. The entry
records how many bursts of its write ID are in flight up to and including the beat's own
burst, and it counts down with every B response for that ID. At zero the completion is
returned on the client's ``rsp_valid`` with the beat's tag. Each port has 16 entries,
and a write with ``req_ack`` set is not accepted while all of them are in use. Writes
without ``req_ack`` do not wait for entries.

A completion can be returned for a beat that was merged into a later beat of the same
address, because both then reach DRAM in one burst.

Ordering rules
--------------

The order of two accepted requests is the order of the cycles in which their handshakes
happen.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Requests that meet
     - Outcome
   * - Write, then read of the same block
     - The read returns data that includes the write. This also holds when the read is
       accepted in the same cycle as the write, from any clients. The read is not sent
       to DRAM until the B response of every earlier write to its block has arrived.
   * - Writes to the same block
     - DRAM receives them in acceptance order. Bursts of one block share one AXI ID,
       and the write path of a port is in order.
   * - Writes to the same 64-byte address, back to back
     - They may be merged into one beat. The bytes of the later beat win.
   * - Read, then write of the same block
     - The order is free. The read may return data that already includes the later
       write. A client that needs the old data must wait for the read response before
       writing.
   * - Reads of any addresses
     - The order is free. Responses of different bursts can return in any order, also
       to one client. Each burst is delivered contiguous.
   * - Completions
     - The order is free, also for beats of one block.

A read that waits for a write holds off further writes to the same write ID on its port
from the next cycle, and a granted read holds them off from the cycle of its grant. Both
last until the read's AR handshake, also while ``arready`` is low. A stream of writes to
a block therefore cannot starve a read of that block, and a write accepted after a read
is granted never sends its AW before that read's AR. Because write IDs are a hash, a read
can also wait for writes to other blocks with the same write ID on its port, and a write
can wait for reads of such blocks. This costs time and never changes data. While one of
its reads waits, a client's later reads wait behind it in its skid buffer.

Buffers
-------

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Structure (per port)
     - Entries
     - Bits
   * - Read tag table
     - 128
     - 128 x 12, plus a 128-bit free map
   * - Write data buffer (``WRITE_BEATS``)
     - 32 beats
     - 32 x 577 (RAM)
   * - Write address buffer
     - 32 bursts
     - 32 x 49
   * - Open burst
     - 1 beat
     - 577 plus 46 bits of burst state
   * - Pending-write table
     - 128 write IDs
     - 128 x 8 counters
   * - Completion entries (``ACK_ENTRIES``)
     - 16
     - 16 x 27
   * - Read skid per client
     - 2
     - 2 x 58, for each of 13 clients

A port accepts a write beat only while the beats in the data buffer, the held beat and
the beat in the input stage number fewer than 32, and while fewer than 128 write bursts
are in flight. The address buffer cannot overflow, because every entry in it has at
least one beat in the data buffer.

Latencies
---------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Path
     - Cycles
   * - Read accepted to ``arvalid``, with no hazard and no contention
     - 2
   * - R handshake to ``rsp_valid`` at the client, with no collision
     - 2
   * - B handshake to write ``rsp_valid``, for the last burst counted by the entry
     - 3
   * - B handshake that clears the last pending write to ``arvalid`` of a waiting read
     - 3
   * - Last beat of a burst accepted, with no later beat for the port, to ``awvalid``
     - ``COALESCE_WAIT`` + 3, or 3 when the beat is the last of its block

With 128 read IDs per port and a 120-cycle DRAM latency, each port sustains close to
one 64-byte read per cycle, and each port accepts one write beat per cycle. The limit of
128 reads in flight bounds the read rate at longer latencies.

Reset
-----

While ``rst_n`` is low, no client request is accepted (``req_ready`` is low). From the
first clock edge of reset, ``rsp_valid`` of every read and write channel is low, the
status outputs are zero, and on both AXI ports ``arvalid``, ``awvalid``, ``wvalid``,
``rready`` and ``bready`` are low. These outputs are driven from registers with a
synchronous reset. In the cycle in which ``rst_n`` falls, before that edge, a response
can still be given. Reset discards every request in flight, so the DDR controller must
be reset with cro_mem. A response that arrives after reset for a request issued before
it is not recognized and can reach a wrong client.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Parameter
     - Default
     - Meaning
   * - ``WRITE_BEATS``
     - 32
     - Depth of the write data and address buffers per port.
   * - ``ACK_ENTRIES``
     - 16
     - Completion entries per port.
   * - ``AGE_LIMIT``
     - 64
     - Cycles of waiting after which a requester bypasses fixed priority.
   * - ``COALESCE_WAIT``
     - 2
     - Idle cycles after which an open write burst closes.

Checks
------

The bound checker ``cro_mem_chk`` asserts on each AXI port that valid and payload hold
until ready, that bursts follow the rules of the address mapping section, that read IDs
are unique in flight and at most 128, that R beats are not interleaved, that every W beat
follows its AW and ``wlast`` marks exactly the last beat, that an AW leaves only with its
whole burst buffered, that no AR is presented while an AW of its write ID waits for its B
response, and that R and B responses carry IDs in flight. For the status outputs it
asserts that ``stat_error`` equals the number of error responses of the previous cycle,
and that ``writes_in_flight`` is at most 128 and not below the number of
AW handshakes still waiting for their B response. On the client side it asserts that
nothing is accepted in reset, that read responses and completions are given only for
accepted requests with their tags, and that each burst arrives contiguous and no longer
than four beats.
