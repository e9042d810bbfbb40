Ingress parser
==============

cro_parse is the ingress unit of one port. It takes the MAC stream a beat at a time, writes every
beat into the port's packet ring, and parses the headers of the frame in a fixed-latency pipeline
that runs alongside. When the frame has ended, the parser writes the frame's entry in the slot
table and either sends a descriptor to the lookup pipeline or decides the verdict itself. The
read-out engine then reads each frame from the ring exactly once. It sends the frame unchanged to
the pass-through stream and, in the same read, sends the payload bytes selected by the verdict to
the emit lane or the store engine, realigned to byte 0. The top instantiates the unit once per
port with the parameter ``PORT`` and with ``FRAG_PAYLOAD`` set, which enables the fragment
payload stream to cro_frag (default 0). While it is 0 the ``frag_pay`` port stays idle.

The unit accepts one 512-bit beat per cycle and reads one beat per cycle out of the ring, so
back-to-back 65-byte frames (two beats each) pass without backpressure when the verdicts keep up.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 18 62

   * - Port
     - Type
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous active-low reset
   * - ``cfg``
     - ``cro_cfg_if.unit``
     - ``enable``, ``digest_key``, ``policy_table`` and ``default_policy`` are read. The other
       fields are ignored.
   * - ``rx``
     - ``cro_axis_if.sink``
     - Ingress frames. ``tuser[0]`` on the last beat is the MAC error flag.
   * - ``pt``
     - ``cro_axis_if.source``
     - Pass-through frames with a ``pt_user_t`` on every beat
   * - ``desc``
     - ``cro_desc_if.parse``
     - TCP descriptors to the lookup pipeline, and slot re-reads
   * - ``frag``
     - ``cro_desc_if.parse``
     - Fragment descriptors to cro_frag. The re-read side is tied off (``reread_ready`` is 0).
   * - ``frag_pay``
     - ``cro_pay_if.source``
     - Fragment payload to cro_frag
   * - ``verdict``
     - ``cro_verdict_if.parse``
     - Verdicts from the lookup pipeline, in pipeline order
   * - ``cut``
     - ``cro_pay_if.source``
     - Payload of ``ACTION_CUT`` verdicts, to the emit lane
   * - ``store``
     - ``cro_pay_if.source``
     - Payload of ``ACTION_STORE`` verdicts, to the store engine
   * - ``event_out``
     - ``cro_event_if.source``
     - ``EVENT_OVERSIZE`` for every dropped frame
   * - ``stat``
     - ``cro_stat_if.source``
     - Counter increments. The interface must be instantiated with ``COUNT`` equal to
       ``cro_parse_pkg::STAT_COUNT`` (22).

The testbench harness ``tb_cro_parse`` exposes the same signals as flat ports
(``s_rx_*``, ``m_pt_*``, ``desc``, ``reread_*``, ``frag_*``, ``verdict*``, ``cut_*``,
``store_*``, ``frag_pay_*``, ``event_*``, ``stat_inc`` and ``stat_amount``) and contains nothing
else. It sets ``FRAG_PAYLOAD``.

Frame acceptance
----------------

``rx.tready`` is high when all of the following hold. It is low during reset.

* ``cfg.enable`` is set, or the beat continues a frame whose first beat has been accepted.
* The ring has a free beat besides the one held for the beat in the ingress register.
* A slot is free besides the one held for a first beat in the ingress register, or the beat
  continues a frame that already has one. The slot is taken on the first beat.
* Fewer than 24 frame-end records wait for their header results.

An accepted beat is first written into the ingress register together with its byte count, and
the ring write, the frame length and the frame-end pointer are computed from that register in the
next cycle. ``tready`` depends on registered state and ``cfg.enable`` only, never on ``tkeep`` or
``tdata``.

A cycle with ``tvalid`` high and ``tready`` low is counted as backpressure while ``cfg.enable``
is 1, so a pause is not counted. Bytes of a beat are counted from ``tkeep``, which must be
contiguous from byte 0, and only the last beat of a frame may be partial. Byte 0 of the frame is
``tdata[7:0]``.

Clearing ``cfg.enable`` pauses ingress at the next frame boundary. When no frame is in progress,
``tready`` falls in the same cycle. Otherwise the remaining beats of the frame are accepted and
``tready`` falls after its last beat, so a frame is never cut in two and no new frame starts while
``cfg.enable`` is 0. Setting ``cfg.enable`` again raises ``tready`` in the same cycle, and nothing
else is needed. The ring and frame-end conditions still apply while a frame is being
finished, and a full ring can still stall it. Frames that were accepted are parsed and read out
normally during the pause. The top holds ``cfg.enable`` low until the flow table has been
cleared, and because no frame is in progress after reset, no beat is accepted before then.

A frame longer than 9,600 bytes is dropped. Beats past the limit are accepted and discarded, and
at the last beat the ring write pointer returns to the start of the frame. The frame's slot stays
in the table, marked as read out, so that slots keep their arrival order. The drop raises
``EVENT_OVERSIZE`` with the port in ``detail[25]`` and the frame length, saturated at 16,383, in
``detail[13:0]``, and it is counted under ``REASON_OVERSIZE``. A frame that is both oversize and
marked bad by the MAC is dropped, because the ring no longer holds it.

Classification
--------------

Each frame gets exactly one outcome. The checks below are applied in order and the first one that
fails decides the reason code. A frame that passes all of them is a good TCP segment and its
descriptor goes to the lookup pipeline.

#. Oversize (dropped, ``REASON_OVERSIZE``).
#. The MAC error flag (``REASON_MAC_ERROR``).
#. A frame shorter than its Ethernet header and tags (``REASON_MALFORMED``).
#. The ethertype after zero, one or two tags (TPID 0x8100 or 0x88A8 in any order) must be 0x0800
   or 0x86DD, else ``REASON_NON_TCP``. A third tag therefore gives ``REASON_NON_TCP``.
#. IP header lengths (``REASON_MALFORMED``): the version must match the ethertype, an IPv4 IHL
   must be at least 5 and the total length at least IHL x 4, and the IP packet must end within the
   frame. Bytes after the IP packet are Ethernet padding and take part in nothing.
#. The IPv4 header checksum must fold to 0xFFFF (``REASON_IP_CHECKSUM``).
#. IPv6 headers. A payload length of 0 (jumbogram) is ``REASON_UNSUPPORTED``. Extension headers
   are then walked as described below.
#. A fragment of a datagram that is not TCP is ``REASON_NON_TCP``, and a TCP fragment is
   ``REASON_FRAGMENT``.
#. The protocol must be TCP (6), else ``REASON_NON_TCP``.
#. The TCP header (``REASON_MALFORMED``): the data offset must be at least 5, the header and its
   options must end within the IP packet and within the first 256 bytes of the frame, and every
   option must be well formed.
#. A routing header with segments left must be of a type whose final destination is known
   (``REASON_SEGMENTS_LEFT``), see `Routing headers`_.
#. The TCP checksum over the pseudo-header and the segment must fold to 0xFFFF
   (``REASON_TCP_CHECKSUM``). The pseudo-header holds the source and destination addresses, the
   protocol 6 and the segment length (16 bits for IPv4, 32 bits for IPv6). A stored checksum of
   0x0000 and one of 0xFFFF are treated like any other value.

IPv6 extension headers
~~~~~~~~~~~~~~~~~~~~~~

The walk starts at the next-header field of the fixed header. Hop-by-hop (0, only directly after
the fixed header), routing (43), destination options (60) and fragment (44) headers are skipped,
in any order. The walk ends at the first other value, which is then classified:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Next header
     - Outcome
   * - 6
     - TCP, checked further
   * - 50, 51, 135, 139, 140, 253, 254, and 0 after the first header
     - ``REASON_UNSUPPORTED`` (the extension headers that are not walked)
   * - Any other value (59, 17, 1, 58 and so on)
     - ``REASON_NON_TCP``

An extension header that would reach past the end of the IP packet or past byte 256 of the frame
is ``REASON_MALFORMED``, and this check comes before the classification of the value that ends the
walk. The walker handles at most eight extension headers, and a chain that is still in extension
headers after eight is ``REASON_UNSUPPORTED``. A fragment header with a nonzero offset ends the
walk, because the bytes behind it are not headers, and its next-header field is the protocol. A
fragment header with offset 0 lets the walk continue. When a chain holds more than one fragment
header, the last one walked gives the fragment fields.

Routing headers
~~~~~~~~~~~~~~~

The walk keeps the routing type, the segments-left field and the header length of the last
routing header it passes. When segments left is zero, the pseudo-header takes the fixed header's
destination. Otherwise it takes the final destination, which is read from the header as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Routing type
     - Final destination with segments left
   * - 0
     - The last complete address, at byte 16n - 8 of the header for a header length of 2n or
       2n + 1
   * - 4 (segment routing)
     - Segment List[0], at byte 8 of the header
   * - Any other, or type 0 or 4 with a header length below 2
     - Unknown. The frame gets ``REASON_SEGMENTS_LEFT`` unless an earlier check decided it.

The address position is computed during the walk in 8-byte units, and the extract stage reads
the address out of the header window with its own shifter beside the TCP header shifter. A known
final destination also replaces the fixed header's destination in the flow key and the policy
lookup, because the replies of the connection carry it as their source.

TCP options
~~~~~~~~~~~

The options between byte 20 and the data offset are walked as a list. EOL (0) ends the list and
the bytes after it are ignored. NOP (1) is one byte. Every other kind needs a length byte of at
least 2, and the option must end at or before the data offset, else the frame is
``REASON_MALFORMED``. A kind at the last option byte, with no room for its length, is malformed
too. Window scale (kind 3, length 3) sets ``wscale_present`` and ``wscale``, clamped to 14.
Timestamp (kind 8, length 10) sets ``ts_present`` and ``ts_value`` to TSval. When either option
appears more than once the last one counts. A known kind with an unexpected length, and every
unknown kind, is skipped by its length.

Fragments
~~~~~~~~~

An IPv4 packet is a fragment when MF is set or its fragment offset is nonzero. An IPv6 packet is a
fragment when a fragment header has a nonzero offset or the M flag set. A fragment header with both
zero (an atomic fragment) is ignored. A TCP fragment is passed through with ``REASON_FRAGMENT`` and
``flow_valid`` 0, its checksum is not checked, and its descriptor goes to the ``frag`` port with
the fields below. With ``FRAG_PAYLOAD`` set, read-out sends the fragment's IP packet, from the
first byte of its IP header to the end of the IP packet, on the ``frag_pay`` port, packed from
byte 0 in the same read as its pass-through beats. Every beat carries a
``pay_meta_t`` with the IP header bytes in ``offset[7:0]``, the TCP data offset of a first
fragment whose header passed the check (else 0) in ``offset[11:8]``, the stream length in
``length``, the slot in ``plan`` and zero elsewhere. Fragment payloads leave in the arrival order
of the port's fragments. The payload is never sent to the ``cut`` or ``store`` port.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Field
     - Value
   * - ``frag.is_fragment``
     - 1
   * - ``frag.ident``
     - The IPv4 identification zero-extended, or the 32-bit IPv6 identification
   * - ``frag.offset_units``, ``frag.more``
     - Fragment offset in 8-byte units, and the MF or M flag
   * - ``frag.l4_sum``
     - Ones-complement sum, not inverted, of the bytes from the end of the IP headers to the end
       of the IP packet. It is 0x0000 only when all those bytes are zero.
   * - ``payload_start``, ``payload_len``
     - The first byte after the IP headers, and the number of bytes up to the end of the IP
       packet
   * - ``key``, ``dir``, ``policy``
     - As for a TCP descriptor. A fragment that carries no TCP fields uses ports 0 in the key.
   * - TCP fields
     - Taken from a first fragment (offset 0) when its data offset and header length pass the TCP
       header check. The option fields also need well-formed options. Otherwise they are 0.

Descriptor fields
-----------------

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Field
     - Value
   * - ``port``, ``slot``
     - ``PORT``, and the slot-table index of the frame
   * - ``key``, ``dir``
     - Canonical flow key and direction, see below
   * - ``seq``, ``ack``, ``flags``, ``window``
     - From the TCP header
   * - ``wscale_present``, ``wscale``, ``ts_present``, ``ts_value``
     - From the options
   * - ``payload_len``
     - IP packet end minus the end of the TCP header
   * - ``payload_start``
     - Frame offset of the first payload byte (end of the TCP header)
   * - ``policy``
     - Overlap policy of the destination address
   * - ``frag``
     - All zero

Flow key and direction
~~~~~~~~~~~~~~~~~~~~~~

Each endpoint is the pair {address, port}, compared as one unsigned number (48 bits for IPv4,
144 bits for IPv6). Endpoint a is the lower one, and the source when both are equal. ``dir`` is 0
when the source is endpoint a. ``port_a`` and ``port_b`` are the ports of a and b.
For IPv4, ``is_ipv6`` is 0 and ``addr_pair`` is {64'b0, address a, address b}. For IPv6,
``is_ipv6`` is 1 and ``addr_pair`` is the 128-bit Toeplitz hash of {address a, address b} under
``cfg.digest_key``. Bit i of the 256-bit input, counted from its most significant bit, selects key
bits i to i+127 (counted from the most significant key bit). The hash is the XOR of all selected
windows, each read with its first key bit as the most significant bit.

Policy lookup
~~~~~~~~~~~~~

The destination address is matched against the valid entries of ``cfg.policy_table`` of the same
family. IPv4 compares ``prefix[31:0]`` over ``prefix_len`` bits (0 to 32), and IPv6 compares
``prefix[127:0]`` (0 to 128). An entry whose length exceeds its family's width never matches. The
longest matching prefix wins, and the lower index wins between equal lengths. Without a match
``cfg.default_policy`` applies. The table is read while the frame is in the parser, five cycles
behind the header extract stage.

Slot table and verdicts
-----------------------

Slots are handed out in arrival order on the first beat of a frame and are freed in the same
order, behind the oldest frame that has not been read out and whose descriptor has been sent.
Ring space is freed with its slot, so the ring is also reclaimed in arrival order. A slot holds:

.. list-table::
   :header-rows: 1
   :widths: 26 16 58

   * - Store
     - Size
     - Contents
   * - Packet ring
     - 512 x 512 bits
     - Every written beat, in a ``cro_ram_1r1w``
   * - Descriptor table
     - 128 x 385 bits
     - ``desc_t`` of every slot, written at the end of the parse, in a ``cro_ram_1r1w``
   * - Frame table
     - 128 x 66 bits
     - Ring start, frame length, payload start, the parser's reason code and the fragment stream
       length, header length and TCP data offset, in a ``cro_ram_1r1w``
   * - Verdict FIFO
     - 128 x 122 bits
     - Verdicts in arrival order, in a ``cro_fifo_direct`` (a ``cro_fifo`` on a RAM, and one more
       in a register ahead of it)
   * - Slot flags
     - 128 x 12 bits
     - Read-out done, descriptor pending, ring end pointer, in flops
   * - Send and bypass queues
     - 3 x 128 x 7 bits
     - Slot indices waiting for the ``desc`` port, the ``frag`` port and bypass read-out

A port numbers its slots 0 to 127 (``PORT_SLOTS`` in ``cro_parse_pkg``). Descriptors, verdicts
and re-reads carry the number in the 8-bit ``slot_t`` of ``cro_pkg`` with the top bit 0, and
``cro_parse_chk`` asserts that every slot number it is given is below 128.

A descriptor is sent from the table in slot order for its port. When its send queue is empty, a
descriptor goes straight to the port's three-entry output buffer as the slot is written, without
the table read. The table's read address and enable are registered, because they drive every
macro of the table, so a descriptor read from the table reaches its output buffer two cycles
after its slot leaves the send queue. A good TCP segment then waits in its slot for the verdict that names it. Verdicts are accepted
whenever ``verdict_ready`` is high, which is always outside reset, because the verdict FIFO holds
one entry per slot. Every other frame (``REASON_FRAGMENT`` included) is queued for read-out at
once with the parser's reason code. A verdict must name a slot whose descriptor was delivered and
that has no verdict yet.

Sizing
~~~~~~

The ring and the slot table are freed in arrival order, so a frame whose verdict is late, or
whose read-out waits for its destination, holds every later frame's beats and slot until it has
been read out. The slot table is sized to hold the frames that arrive at 100 Gb/s during the life
of a slot whose lookup misses the record cache. On the wire a frame takes 20 bytes more than its
length (preamble, start delimiter and gap), and a cycle of 2.604 ns carries 32.55 bytes at
100 Gb/s.

.. list-table::
   :header-rows: 1
   :widths: 52 48

   * - Figure
     - Value
   * - 65-byte frames (two beats each), beats written per cycle
     - 2 / (85 / 32.55) = 0.766
   * - 64-byte frames (one beat each), slots taken per cycle
     - 1 / (84 / 32.55) = 0.388
   * - Descriptor latency after the last beat, 65-byte frame
     - 15 cycles (``latency_test``)
   * - Verdict latency of a hit and of a miss, 120-cycle DRAM
     - 17 cycles and 176 to 185 cycles (``hit_passes_miss`` of
       ``dv/tests/unit/lookup/test_lookup.py::test_lookup``)
   * - First pass-through beat after the verdict
     - 7 cycles (``latency_test``)
   * - Life of a 65-byte frame's slot on a miss, first beat to reclaim
     - about 1 + 15 + 185 + 7 + 2 + 1 = 211 cycles
   * - Slots needed, 64-byte frames behind a miss
     - 0.388 x 211 = 82
   * - Ring beats needed, 65-byte frames behind a miss
     - 0.766 x 211 = 162
   * - Table of 128 slots
     - 330 cycles of 64-byte frames and 334 cycles of 65-byte frames
   * - Ring of 512 beats
     - 668 cycles of 65-byte frames

A cached flow's slot lives at most about 46 cycles past its last beat (``test_latency`` of
``dv/tests/top/test_top.py`` measures 41 cycles to the first payload byte at the scanner for a
500-byte payload, and payloads of 200 bytes or fewer take 46, against a target of 48), which needs
about 18 slots and 36 beats, so the miss sets the size of the slot table. A verdict latency of up to about 300 cycles (330 cycles less the parse and the read-out)
is held without backpressure, about 120 cycles more than a miss takes at the 120-cycle DRAM
model.

The ring also absorbs the read-out stalls of the store path, which the lookup latency does not
show. With a 256-beat ring, ``test_line_rate_out_of_order[5]`` of ``dv/tests/top/test_top.py``
under ``make measure`` (seed 12345) saw 502 and 41 backpressure cycles on ports 0 and 1, and
none with 512 beats and 128 slots, so the ring keeps 512 beats. It holds one frame of the
9,600-byte limit (150 beats) whole.

Read-out picks the next frame from the oldest bypass frame and the head of the verdict FIFO,
alternating when both are waiting, so neither kind waits behind the other. Bypass frames leave in
arrival order among themselves, and verdict frames in verdict order.

A verdict that arrives while the FIFO is empty is held in the register and is the head in the
next cycle, because the RAM of the FIFO takes three cycles from push to head. Verdicts that arrive
while the register is full go through the FIFO behind it.

Read-out and realignment
~~~~~~~~~~~~~~~~~~~~~~~~

Each beat of the frame is read from the ring once. The pass-through beat carries the ring data
with ``tkeep`` set from the frame length. ``tuser`` carries ``flow_valid``, ``flow_id``, ``dir``
and ``reason`` of the verdict. A frame decided by the parser has ``flow_valid`` 0, ``flow_id`` 0,
``dir`` 0 and the parser's reason.

When the verdict's action is ``ACTION_CUT`` or ``ACTION_STORE``, frame bytes
``payload_start + trim`` to ``payload_start + trim + length - 1`` are sent to the ``cut`` or
``store`` port, packed from byte 0, in beats of 64 bytes with the last beat partial. Every beat
carries ``pay_meta_t`` with ``flow_id``, ``dir``, ``offset``, ``length``, ``plan``,
``end_of_stream`` and ``abort`` from the verdict and ``gap`` 0. A verdict with length 0 and
``end_of_stream`` or ``abort`` set sends one beat with ``keep`` 0 and ``last`` 1. A verdict with
length 0 and neither flag sends nothing. The verdict's bytes must lie within the frame's payload.

A payload beat is built from the current ring beat and the one before it. When the payload ends in
the ring beat that also completes the previous payload beat, one more payload beat follows with no
ring read. That beat is sent together with the next frame's first pass-through beat, which never
carries payload, or on its own when the next frame's beat is not ready. If the destination of a
beat is not ready, read-out stops, and the pass-through stream stops with it.

Re-reads
~~~~~~~~

A re-read presented on ``reread_valid`` and ``reread_slot`` is answered on ``reread_rsp_valid``
and ``reread_rsp_desc`` exactly two cycles later. ``reread_ready`` is high outside reset, because
re-reads take priority over the descriptor sends that share the table's read port.

Pipeline
--------

The parse pipeline never stalls. Its stages are listed below with the cycle in which each
completes, counted from the cycle in which the beat that completes the header window (beat 3, or
the last beat of a shorter frame) is accepted.

.. list-table::
   :header-rows: 1
   :widths: 12 10 78

   * - Stage
     - Cycle
     - Work
   * - ingress
     - 1
     - The beat and its byte count are registered
   * - capture
     - 2
     - The first 256 bytes of the frame are copied, with missing bytes as zero
   * - s1
     - 3
     - VLAN tags and ethertype
   * - s2
     - 4
     - IP header fields, IP end, and the table of 25 possible IPv6 extension header positions
   * - w1, w2
     - 5, 6
     - Extension header walk, four headers per stage
   * - x
     - 7
     - TCP header extract, chain outcome, checksum byte ranges, pseudo-header
   * - side units
     - 12
     - Checksum trees (two 32-bit add levels per stage, four stages), option walk (five stages),
       endpoint order and Toeplitz hash, policy match, all aligned to five stages
   * - join
     - 13 or later
     - The header result waits for its frame-end record, which carries the frame length, the
       MAC flag and the sum of the payload beyond byte 256
   * - c1, c2
     - +2
     - Checksum fold, reason, descriptor. The slot entry is written.

The tail sum covers bytes 256 and beyond up to the IP end, masked beat by beat with the IP end
that is taken from the first beat. It is ready six cycles after the last beat is accepted.

With a single frame and an idle pipeline, ``latency_test`` of ``dv/tests/unit/parse/parse_tb.py``
measures the cycles from the clock edge that accepts a beat or a verdict to the edge that raises
the next valid. The descriptor is valid on ``desc`` 15 cycles after the last beat of a 65-byte
frame, 10 cycles after that of a 554-byte frame and 9 cycles after that of a 1,454-byte frame.
The first pass-through beat is valid 5 cycles after the verdict is accepted.

Statistics
----------

Each index of ``stat.inc`` pulses for one cycle per event, with the amount in the matching
``stat.amount`` entry.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Index
     - Counts
   * - 0
     - Frames received (last beats accepted), amount 1
   * - 1
     - Bytes received, amount the bytes of the accepted beat
   * - 2
     - Cycles with ``rx.tvalid`` high and ``rx.tready`` low while ``cfg.enable`` is 1, amount 1
   * - 3 + r
     - Frames given reason r by the parser (r from 1 to 18, only the parser's codes occur), amount
       1. Index 3 is unused.

Reset and configuration
-----------------------

Reset clears the ring and slot pointers, every queue and every pipeline valid. Frames in flight
are lost, and no port accepts a transfer while reset is asserted. The configuration fields are
sampled as frames pass, so ``digest_key`` and the policy table should be changed only while
ingress is paused and the parser is empty, or with the table update rules of the register map.
A pause (see `Frame acceptance`_) stops ingress between frames while read-out goes on.

Verification
------------

Bound checkers (``cro_parse_chk`` and the checkers of the rx, build, slots and read-out modules)
assert AXI4-Stream stability on every stream, that ingress pauses only between frames, the
two-cycle re-read latency, ring and slot-table occupancy bounds, that no internal queue
overflows, that a verdict names a delivered descriptor, that every slot number on the ports is
below 128, and that no frame is read out before its verdict or more than once.

