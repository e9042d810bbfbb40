TCP state stage
===============

cro_tcpst applies the TCP rules of the lookup pipeline to one flow record. It is a pure function
of the request, the record that cro_fcache found or created for it, the current tick and the
configuration. It returns the updated record, the payload action, the verdict fields, the segment
store operation and at most one event. The unit holds no state between requests, because the
pipeline registers carry every value a request needs. One request is accepted every cycle and its
result appears exactly five cycles later (``LATENCY`` = 5).

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Port
     - Direction
     - Description
   * - ``clk``
     - in
     - Pipeline clock, 384 MHz
   * - ``rst_n``
     - in
     - Synchronous reset, active low. It clears the valid bits of the pipeline. Requests
       presented while it is low are dropped.
   * - ``cfg``
     - in
     - ``cro_pkg::cfg_t``. Only ``midstream_pickup``, ``idle_timeout``, ``half_open_timeout`` and
       ``close_timeout`` are read, in the first stage.
   * - ``port.in_valid``, ``port.in_data``
     - in
     - One ``tcpst_in_t`` request per cycle. There is no ready, because the stage never stalls.
   * - ``port.out_valid``, ``port.out_data``
     - out
     - The ``tcpst_out_t`` result, valid five cycles after the request

The request carries the pipeline request ``req`` (with the descriptor ``req.desc`` of a packet or
the control request ``req.ctl``), the record, the lookup outcome ``lookup`` and the current tick
``now``. The result returns ``req`` unchanged together with the fields below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``record``
     - The record to write back
   * - ``write_back``
     - The record must be written into the cache line
   * - ``delete_flow``
     - The flow found by the lookup is deleted
   * - ``recreate``
     - A new connection on the same key replaces the deleted flow, and ``record`` is the new one
   * - ``pkt_class``
     - Sequence class of the packet
   * - ``reason``
     - Reason code for pass-through, ``REASON_NONE`` when the packet was accepted
   * - ``action``
     - ``ACTION_CUT``, ``ACTION_STORE`` or ``ACTION_NONE``
   * - ``dir``
     - Record direction of the sender
   * - ``lane``
     - Lane of the sender's direction
   * - ``seq``, ``offset``
     - Sequence number and stream offset of the first kept byte
   * - ``trim``, ``length``
     - Old bytes cut from the front of the payload, and kept bytes
   * - ``end_of_stream``
     - The in-order FIN of the direction is delivered with this packet
   * - ``abort``
     - A valid RST ends the open stream of each direction
   * - ``seg_op``
     - Operation for cro_seg
   * - ``event_valid``, ``event_data``
     - Event for the event queue
   * - ``seg_dir0``, ``seg_dir1``
     - ``seg_dir_t`` of each record direction as it was before the request: ``seg_ptr``,
       ``seg_valid``, ``next_seq``, ``isn``, ``lane``, ``open``, ``ctx_valid`` and
       ``ctx_replay``. Dispatch builds ``SEG_DELETE`` and ``SEG_FLUSH_ALL`` from them, because
       a recreate returns the new record.
   * - ``prior``
     - ``tcpst_prior_t``: ``last_seen`` and the sender's ``ts_recent``, ``lane``,
       ``lane_valid`` and ``fin_seen`` as the request found them. Dispatch writes them back
       when cro_seg refuses a store for a held FIN or answers it as old (:doc:`flow`).

Directions
----------

Direction 0 of a record belongs to the initiator of the connection, the sender of the SYN or of
the first packet of a picked-up flow. The record field ``initiator`` holds the canonical direction
bit (``desc.dir``) of that endpoint. The sender of a packet therefore owns record direction
d = ``desc.dir`` XOR ``initiator``, and its peer owns direction r, the other one.

Payload of direction d is checked against the receive window of r, which is the first that
applies of:

* 65,535 x 2^14 (0x3FFF_C000) when r is still in ``TCP_NONE``,
* ``r.window`` unshifted when ``r.syn_window`` is set, because the field came from a SYN or
  SYN+ACK (RFC 7323, 2.2),
* 65,535 x 2^14 when ``r.wscale`` is ``WSCALE_UNKNOWN``,
* ``r.window`` shifted left by ``r.wscale``.

All sequence arithmetic is modulo 2^32. "Before" and "after" compare two sequence numbers by the
sign of their 32-bit difference, and the window test compares the distance from the in-order point
to the end of the packet as an unsigned number, so a packet or hole that straddles the 2^32 wrap is
classed like any other.

Packets
-------

Requests from ``SOURCE_PORT0``, ``SOURCE_PORT1`` and ``SOURCE_FRAG`` are packets. A packet is
taken through the steps below in order. A step that gives a reason other than ``REASON_NONE`` ends
the processing, and later steps change nothing.

Handshake
~~~~~~~~~

A SYN without ACK from a direction in ``TCP_NONE`` opens that direction. The direction records
``isn`` = seq, ``next_seq`` = seq + 1, the raw window with ``syn_window`` set, ``wscale`` from the
option field limited to 14 (``WSCALE_UNKNOWN`` when the option is absent), ``ts_enabled`` from the
presence of the timestamp option and ``ts_recent`` = TSval, and enters ``TCP_SYN``.

A SYN+ACK from a direction in ``TCP_NONE`` whose peer is in ``TCP_SYN`` opens its direction in the
same way. A direction opened while its peer is in ``TCP_SYN``, by this SYN+ACK or by the second SYN
of a simultaneous open, settles the options of both. Both directions then use scale 0 unless
neither ``wscale`` is ``WSCALE_UNKNOWN``, and both have timestamps disabled unless both SYNs
carried them.

The ACK of a packet acknowledges the peer's SYN when (ack - ``r.isn`` - 1) mod 2^32 is at most
(``r.next_seq`` - ``r.isn`` - 1) mod 2^32, that is from ISN + 1 up to the peer's in-order point,
which lies beyond ISN + 1 when the SYN carried data (RFC 9293, 3.10.7.3). A SYN+ACK that opens its
direction, or an ACK without SYN, makes the peer ``TCP_OPEN`` when the peer is in ``TCP_SYN`` and
its SYN is acknowledged. A SYN or SYN+ACK from a direction already in ``TCP_SYN`` with the same
sequence number as its ISN is a retransmission and passes on with nothing changed. Every other SYN
gets ``REASON_OUT_OF_WINDOW``, ``EVENT_OUT_OF_WINDOW`` and ``CLASS_OUTSIDE``.

A packet without SYN from a direction in ``TCP_NONE`` gets ``REASON_NO_FLOW`` and changes
nothing, including the peer's state, unless the flow was picked up (see `Midstream pickup`_).

Window and sequence class
~~~~~~~~~~~~~~~~~~~~~~~~~

Every packet with ACK that reaches this point, or is a valid RST, copies its raw window field into
``d.window`` and its SYN flag into ``d.syn_window``. This is done before the sequence class is
known, so a packet that is later found old, outside the window or failing PAWS still updates the
window.

With n = ``d.next_seq``, s the sequence number of the first payload byte, L the payload length
and F = 1 for a FIN (the FIN takes one sequence number after the payload), the packet is classed
as follows. The first matching row applies.

.. list-table::
   :header-rows: 1
   :widths: 20 42 38

   * - Class
     - Condition
     - Outcome
   * - ``CLASS_CONTROL``
     - L = 0 and no FIN
     - Reason ``REASON_NONE``, action none
   * - ``CLASS_OUTSIDE``
     - d is ``TCP_CLOSED`` and s + L is not before n
     - ``REASON_OUT_OF_WINDOW``, ``EVENT_OUT_OF_WINDOW``, not stored
   * - ``CLASS_IN_ORDER``
     - s = n
     - Kept bytes L
   * - ``CLASS_PARTLY_OLD``
     - s before n, and s + L + F after n
     - ``trim`` = n - s, kept bytes L - ``trim``, then as in order
   * - ``CLASS_OLD``
     - s before n, and s + L + F not after n
     - ``REASON_OLD_DATA``, action none
   * - ``CLASS_FUTURE``
     - s after n, and (s + L + F - n) mod 2^32 at most the window of r
     - Stored
   * - ``CLASS_OUTSIDE``
     - any other packet
     - ``REASON_OUT_OF_WINDOW``, ``EVENT_OUT_OF_WINDOW``, not stored

The first payload byte of a SYN or SYN+ACK has sequence number seq + 1, because the SYN itself
takes seq. For every other packet s = seq.

A closed direction has n one past its FIN, so the second row refuses every byte at or after the
FIN and every later FIN, while a FIN retransmitted at its own sequence number is old. A FIN held
out of order is known only to cro_seg, which refuses bytes beyond it in the same way
(:doc:`seg`).

Timestamps
~~~~~~~~~~

When ``d.ts_enabled`` is set and the packet carries a timestamp, a TSval that is before
``d.ts_recent`` by signed 32-bit difference turns the packet into ``CLASS_DROPPED`` with
``REASON_PAWS`` and ``EVENT_PAWS``, whatever its class was. A packet that passes and is in order
or partly old sets ``d.ts_recent`` to its TSval. A direction that was opened or picked up by this
packet has just copied the TSval and never fails.

Lane binding
~~~~~~~~~~~~

A direction is bound to a lane by the first packet with payload (L > 0) that reaches the
sequence class, whatever class it gets: in order, partly old, old, future, outside the window or
dropped by PAWS. ``d.lane`` becomes the port of arrival (``desc.port``) and ``d.lane_valid`` is
set, and the binding holds for the life of the flow. Packets refused before the class (lookup,
expiry, reset or closed flow, handshake refusal, a direction without state, and every RST) bind
nothing, and neither do packets without payload. Dispatch undoes the binding when cro_seg refuses
the packet's store for a held FIN (:doc:`flow`).

Payload action
~~~~~~~~~~~~~~

In-order and partly old payload is cut through (``ACTION_CUT``) when the direction has no segment
array (``d.seg_valid`` clear) and the packet arrived on the lane's port. The stage then moves
``d.next_seq`` to s + L + F. Otherwise the payload is stored (``ACTION_STORE``, ``SEG_DATA``), and
``d.next_seq`` is left for cro_seg, whose result carries the new in-order point into the
write-back. A direction without an array may owe a gap marker, held in bit 0 of ``d.seg_ptr``
(see :doc:`interface`, "Buffering and overlaps"). The stage passes it through unchanged, and
dispatch puts it on the cut or hands it to cro_seg with the store.

Future payload is always stored (``ACTION_STORE``, ``SEG_DATA``). A FIN on future payload sets
``d.fin_seen``.

A reassembled datagram (``SOURCE_FRAG``) is never cut through, because its payload is already in
pool blocks. Its in-order, partly old or future payload is stored with ``SEG_DATAGRAM`` in place
of ``SEG_DATA``, and ``d.next_seq`` is left for cro_seg. A datagram whose lookup deletes a flow
with ``seg_valid`` or an open stream gets action none and ``SEG_DELETE``, because a request has
one segment operation, and its chain is returned to cro_frag. A datagram whose bytes are all old
but whose FIN is new is stored with length 0, and cro_seg ends its stream with a stream end,
because no frame carries the FIN.

A FIN that is cut through reaches its direction's in-order point. The direction enters
``TCP_CLOSED`` and ``end_of_stream`` is set. A FIN without payload at s = n is in order, so it is
cut through with length 0 when the direction has a lane. A direction without a lane has never
carried payload and has no bursts, so its in-order FIN without payload gets action none and no
``end_of_stream``, while ``d.next_seq`` moves past the FIN and the direction enters
``TCP_CLOSED`` as for a cut. When such a direction holds a segment array the FIN is stored
instead.

Last seen
~~~~~~~~~

``last_seen`` is set to ``now`` by every packet classed control, in order, partly old or future,
and by a valid RST. Packets that are old, outside the window, dropped by PAWS or refused in an
earlier step leave it unchanged, so such traffic cannot keep a flow alive. Dispatch puts it back
when cro_seg refuses the packet's store for a held FIN.

Special cases
-------------

Lookup outcome and expiry
~~~~~~~~~~~~~~~~~~~~~~~~~

``LOOKUP_REFUSED`` gives ``REASON_TABLE_FULL`` and ``EVENT_TABLE_FULL``, and ``LOOKUP_ABSENT``
gives ``REASON_NO_FLOW``. Neither writes back.

A found record is expired when its timeout is not zero and (``now`` - ``last_seen``) mod 2^24 is
greater than the timeout, so a timeout of zero never expires a record. The timeout is
``close_timeout`` when ``reset_seen`` is set or both directions are ``TCP_CLOSED``,
``half_open_timeout`` when no direction is ``TCP_OPEN`` or ``TCP_PICKED``, and ``idle_timeout``
otherwise. An expired record is deleted (``delete_flow``, and ``SEG_DELETE`` when either direction
has ``seg_valid`` or an open stream). A SYN without ACK, or any packet while ``midstream_pickup`` is set, then creates
a new connection in its place (``recreate``) and is processed as for a created record. Any other
packet gets ``REASON_NO_FLOW``.

A created or recreated record keeps ``valid``, ``key``, ``flow_id`` and ``spare``, and starts with
both directions, ``reset_seen`` and ``picked_up`` cleared. ``initiator`` becomes ``desc.dir``, so
the packet's sender is direction 0. A SYN without ACK then opens direction 0. Any other packet
sets ``picked_up`` and picks up direction 0. The cache assigns the new flow ID of a recreated
connection, and this stage passes ``flow_id`` on unchanged.

Reset and closed flows
~~~~~~~~~~~~~~~~~~~~~~

A record with ``reset_seen`` set, or with both directions ``TCP_CLOSED``, accepts only a SYN
without ACK, which deletes it and recreates the flow on the same key (``delete_flow``,
``recreate``, and ``SEG_DELETE`` when the old record had segments or an open stream). Every other packet gets
``REASON_FLOW_RESET`` and changes nothing, ``last_seen`` included.

Midstream pickup
~~~~~~~~~~~~~~~~

In a flow with ``picked_up`` set, a packet without SYN from a direction in ``TCP_NONE`` picks the
direction up. It records ``next_seq`` = seq, ``isn`` = seq - 1, ``wscale`` = ``WSCALE_UNKNOWN``,
the raw window with ``syn_window`` clear, ``ts_enabled`` from the timestamp option's presence and
``ts_recent`` = TSval, and enters ``TCP_PICKED``. The packet is then in order, and its first byte
has stream offset 0.
Because the scale is unknown, the payload of the peer is checked against the largest window,
65,535 x 2^14.

RST
~~~

A RST is judged after the handshake and pickup steps and before PAWS, against the sequence number
of the packet itself.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Condition
     - Outcome
   * - seq = ``d.next_seq``
     - Valid. Both directions enter ``TCP_RESET``, ``reset_seen`` is set, ``abort`` is set,
       ``EVENT_RST_VALID`` is raised, ``seg_op`` is ``SEG_FLUSH_ALL`` when either direction has
       ``seg_valid`` or an open stream, and the reason is ``REASON_NONE`` with
       ``CLASS_CONTROL``.
   * - 0 < seq - ``d.next_seq`` < window of r
     - ``REASON_RST_INEXACT`` and ``EVENT_RST_INEXACT``, nothing else changes
   * - any other
     - ``REASON_OUT_OF_WINDOW``, ``EVENT_OUT_OF_WINDOW`` and ``CLASS_OUTSIDE``

Payload on a RST is never delivered, so every RST has action none.

A direction's stream is open when its ``ctx_valid`` is set, which dispatch does for every packet
that is cut through or stored at the in-order point and for every segment result that leaves a
drain in the direction's array, and the direction is neither ``TCP_CLOSED`` nor ``TCP_RESET``. An
open stream must still end with abort, also when nothing of it is buffered, so a deletion or
valid RST goes to cro_seg whenever either direction is open. The flag is taken from the record
before the request. When the same packet deletes
an expired flow and then resets the recreated one, ``seg_op`` stays ``SEG_DELETE`` for the old
flow's segments.

Control requests
----------------

Requests from the other sources leave both directions of the record unchanged. They write back
exactly when the lookup found the record, and report ``dir`` = ``ctl.dir``, ``seq`` = ``ctl.seq``,
the lane of that direction, ``CLASS_CONTROL``, ``REASON_NONE``, action none and zero offset,
trim and length.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Source
     - Outcome
   * - ``SOURCE_AGE_PROBE``
     - An expired record (same rule as for packets) is deleted, with ``SEG_DELETE`` when either
       direction has ``seg_valid`` or an open stream. Otherwise nothing changes.
   * - ``SOURCE_AGE_FLUSH``, ``SOURCE_SEG_FLUSH``
     - ``SEG_FLUSH`` for ``ctl.dir`` when the record was found and its ``flow_id`` equals
       ``ctl.flow_id``. A flush for an older flow of the key, deleted since it was chosen, changes
       nothing. A ``SOURCE_AGE_FLUSH`` request that flushes a direction with ``seg_valid`` also
       raises ``EVENT_PRESSURE_FLUSH`` with ``seq`` set to that direction's ``next_seq`` (the
       in-order point before the flush) and ``detail`` set to ``ctl.detail[23:0]``, the block
       count that cro_age tracked for the direction. Dispatch replaces that detail with the count
       cro_seg finds (:doc:`flow`).
   * - ``SOURCE_DRAIN``
     - ``SEG_DRAIN_END`` for ``ctl.dir``, whether or not the record was found, so that cro_seg can
       free the segment array of a deleted flow

Verdict fields
--------------

``dir`` is the record direction d of the sender, not the canonical direction bit. For a packet
that has no record (refused, absent, or expired without recreation) ``dir`` is ``desc.dir``,
``lane`` is 0 and ``offset`` is 0. Otherwise ``lane`` is ``d.lane`` after any binding.

A packet refused before it is classed reports ``CLASS_CONTROL``, except a refused SYN or RST with
``REASON_OUT_OF_WINDOW``, which reports ``CLASS_OUTSIDE``.

``seq`` is s + ``trim`` for a packet with payload or FIN, and seq for a control packet. ``offset``
is (``seq`` - ``d.isn`` - 1) mod 2^32, using the ISN after any handshake or pickup step of the same
packet. ``trim`` and ``length`` are both 0 when the action is none. ``trim`` + ``length`` equals
the payload length otherwise.

A deleted record that is not recreated is returned with ``valid`` cleared. ``write_back`` is set
for a packet exactly when the returned record differs from the one received, ``last_seen``
included, and never for ``LOOKUP_ABSENT`` or ``LOOKUP_REFUSED``.

Events of packets carry ``kind``, the record's ``flow_id`` (0 for ``EVENT_TABLE_FULL``),
``dir`` as in the verdict, the packet's sequence number and the payload length in ``detail``. A
request raises at most one event.

Pipeline
--------

Each stage is limited to about two 32-bit add or compare levels. Only the first stage reads
``port.in_data`` and ``cfg``, and the result leaves from the output register. Stages 1 and 2, the
sequence and window arithmetic, are placed in their own module ``cro_tcpst_seq``, which hands its
register (``cro_tcpst_pkg::stage2_t``) to the decision stages in ``cro_tcpst``.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - 1
     - Sender and peer directions, age of the record and its timeout, s and s + L + F, seq -
       ``d.next_seq`` for the RST test, window of r (barrel shift up to 14), ACK and the peer's
       ``next_seq`` relative to its ISN + 1, TSval against ``d.ts_recent``
   * - 2
     - Expiry compare, distances of s and s + L + F from ``d.next_seq``, their sign, zero and
       window compares, RST window compare, ACK of the peer's SYN, ``trim``
   * - 3
     - Lookup outcome, expiry and reset handling, handshake and pickup decisions, RST outcome,
       sequence class, PAWS, reason and event, kept bytes
   * - 4
     - New record (handshake, pickup, RST, window, timestamp, lane, ``next_seq``, FIN,
       ``last_seen``), action, ``seg_op`` and verdict fields
   * - 5
     - Stream offset, record compare for ``write_back``, output register

Assertions
----------

The bound checker ``cro_tcpst_chk`` delays every request by ``LATENCY`` cycles and compares it with
the result.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Property
     - Check
   * - ``a_latency``, ``a_valid_in_reset``
     - ``out_valid`` follows ``in_valid`` by exactly ``LATENCY`` cycles and is low in reset
   * - ``a_request_passes``
     - ``req`` is returned unchanged
   * - ``a_write_back_packet``, ``a_unchanged_without_write_back``, ``a_no_write_back_without_record``
     - ``write_back`` matches a change of the record, and absent or refused lookups never write
       back or delete
   * - ``a_wscale_dir0``, ``a_wscale_dir1``
     - A scale written by the stage is at most 14, or unknown in a picked-up flow or for the
       sender of a SYN without the option
   * - ``a_cut_advance``, ``a_cut_from_next_seq``, ``a_next_seq_held``, ``a_peer_next_seq_held``
     - ``next_seq`` moves only on a cut or a FIN without a lane, from the first kept byte by the
       kept bytes plus an in-order FIN, and the peer's ``next_seq`` never moves
   * - ``a_payload_binds_lane``, ``a_lane_kept``, ``a_action_has_lane``, ``a_lane_less_fin``
     - A classed packet with payload leaves its direction bound, a bound lane never changes, a
       cut goes to the bound lane, and a FIN without a lane closes its direction by one sequence
       number without a burst
   * - ``a_kept_bytes``, ``a_nothing_kept``, ``a_rejected_not_kept``
     - ``trim`` + ``length`` is the payload length for a kept packet, and a refused packet keeps
       nothing
   * - ``a_cut_no_seg_op``, ``a_store_seg_data``, ``a_end_of_stream_cut``, ``a_abort_on_valid_rst``
     - Action, ``seg_op``, ``end_of_stream`` and ``abort`` agree
