Protocol models
===============

The flow record of a connection can be held in four places at once: its home slot in DRAM (a
way of a cuckoo bucket) or in the on-chip stash, a line of cro_fcache, the fcache write-back
buffer, and the table engine of cro_flow while a displacement moves it. Two Murphi models check
that these copies never disagree and that one flow's requests are applied in arrival order. Both
are run with rumur by ``make model``, which calls ``dv/murphi/run.sh``. The models are not part of
CI.

The rules below are part of the specification of cro_flow, cro_fcache and cro_mem. Where the
architecture left a choice open, the choice made in the model is given here and the RTL must
follow it.

Message model
-------------

``dv/murphi/flow_msg.m`` models cro_fcache, the table engine and cro_mem as agents that exchange
messages. A request is applied to the cache in one step, so the model checks the protocol and not
the pipeline timing.

Contents
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Agent
     - State in the model
   * - Lookup pipeline
     - requests per flow, a touch (create if absent, then update) or a delete
   * - cro_fcache
     - lines with valid, dirty, pin and home; write-back buffer; miss entries with a queue of
       merged requests and the fill data
   * - Table engine
     - one lookup context per miss entry with its stale bit; pending write-throughs with their
       claims; bucket locks; one re-insertion from the stash at a time, with a chain of up to
       two victims
   * - cro_mem
     - an issue-ordered list of reads and writes; a request may complete when no earlier write
       to the same block is outstanding
   * - Channels
     - engine to fcache in order (fill, rehome, report); one rehome acknowledgement at a time

Record data is a version number that every applied touch increments. Messages that a state does
not expect (a fill for an entry that is not waiting, a read for a context that did not issue it,
an acknowledgement for the wrong flow) are assertion failures.

Sizes
~~~~~

.. list-table::
   :header-rows: 1

   * - Item
     - Size
   * - Flows
     - 4 (A with candidate buckets 0 and 1, B with 1 and 2, C with 0 and 1, F with 2 and 3)
   * - Table
     - 4 buckets of one way, 2 stash slots. F starts in bucket 2 and has no requests.
   * - Chain
     - up to 2 victims
   * - fcache
     - one set of 2 ways, a one-entry write-back buffer, 2 miss entries of 2 requests
   * - cro_mem
     - 3 outstanding requests
   * - Engine to fcache channel
     - 2 messages
   * - Requests
     - every flow opens with a touch and its second request, if any, is a delete. The main run
       gives B two requests and A and C one. The mover run gives C two and A and B one.

One way per bucket is used because three flows cannot fill a pair of two-way buckets, and a
displacement needs a new flow whose two buckets are both full. With the candidate sets above,
A and C share both buckets (so two creations race for one way). When C is re-inserted from the
stash, B in bucket 1 can only move to bucket 2, which F holds, and F can move to bucket 3, so
the chain C, B, F of two victims is the one the model must find. Two victims is the smallest
chain in which a move is made before another move's record is looked up, fetched, evicted,
deleted or created again. F never has a request, so it is never cached and its rehome is always
answered without data.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Property
     - Kind
     - Meaning
   * - no two records share a slot
     - invariant
     - every holder that names a slot as a home (DRAM contents after pending writes, lines,
       write-back entries, arrived fills, pending write-throughs) names the same flow, outside
       buckets locked by a displacement
   * - every live record has exactly one home
     - invariant
     - a live record is in exactly one slot, a deleted one in none once its cached copy is gone,
       and a cached line names the slot that holds its record
   * - memory and cache hold the newest version
     - invariant
     - a record with no cached copy and not held by the engine has the newest version in its
       home
   * - fill brings a stale record
     - assertion
     - a lookup that finds a record returns the newest version
   * - request processed out of order
     - assertion
     - one flow's requests are applied in arrival order
   * - deadlock
     - rumur
     - every state has a successor other than itself; the state in which every request is done
       restarts the model

Cover properties confirm that the runs reach a lookup made stale by a claim or lock, a rehome
answered from a line, from the write-back buffer and from an arrived fill, a rehome refused for a
deleted record, a re-read of the victim slot, a displacement with a victim, a chain of two
victims reaching the mover, a refusal after a victim has moved, a pinned dirty line, a full
merge queue and the write-back of a deleted record. A cover that is not reached fails the run.

Pipeline model
--------------

``dv/murphi/flow_pipe.m`` models the lookup pipeline one clock per rule: arbiter, hash, hazard
check, fcache tag, fcache data read, tcpst and write-back, with the hazard table, the parking
queues and the miss entries. No stage stalls. In each cycle the model chooses whether an ingress
request arrives, whether one outstanding miss receives its fill, and which way that fill
replaces. A read at the data stage returns the line as it was before the write-back of the same
cycle.

.. list-table::
   :header-rows: 1

   * - Item
     - Size
   * - Flows
     - 3, two requests each
   * - fcache
     - one set of 2 ways
   * - Parking queue
     - 2 requests per flow
   * - Miss entries
     - one per flow, 2 merged requests each

The model checks that one flow's requests complete in arrival order, that every request reads
the record written by the previous request of its flow, that a hit and a replayed request still
find their line, that no queue overflows, and, as a rumur liveness property, that from every
state all requests can complete. Cover properties confirm that a parked request is re-presented,
that a merged request is replayed with more behind it, and that another flow completes while a
request is parked.

Results
-------

The results below come from ``dv/murphi/run.sh``, the script behind ``make model``, with two
verifier threads on a shared eight-core machine that was running other builds at the time.
The old variants are copies of the model with one fix switched off, and the run passes only if
each fails with the property named. The number of states explored before a failure varies from
run to run with the scheduling of the threads. Times are verifier run times and do not include
compiling the generated C, which takes about half a minute per model.

.. list-table::
   :header-rows: 1

   * - Run
     - Variant
     - Result
     - States
     - Time
   * - flow_msg
     - fixed, B with two requests
     - passes
     - 1,558,833
     - 136 s
   * - flow_msg_mover
     - fixed, C with two requests
     - passes
     - 1,243,059
     - 141 s
   * - flow_msg_noclaim
     - ``FIX_CLAIM`` false
     - fails "no two records share a slot"
     - 181
     - below 1 s
   * - flow_msg_norehome
     - ``FIX_REHOME`` false
     - fails "memory and cache hold the newest version"
     - 86,147
     - 8 s
   * - flow_msg_noclear
     - ``FIX_CLEAR`` false
     - fails "every live record has exactly one home"
     - 160,047
     - 10 s
   * - flow_pipe
     - fixed
     - passes, liveness included
     - 372,540
     - 25 s
   * - flow_pipe_window
     - ``FIX_WINDOW`` false
     - fails "every request reads the newest record"
     - 41,839
     - below 1 s

Counterexamples
---------------

Each counterexample is kept as a short sequence of colliding operations in
``dv/tests/cases/murphi/`` for the directed tests of cro_flow and cro_fcache.

.. list-table::
   :header-rows: 1

   * - Case
     - Failing sequence
     - Rule
   * - ``r1_shared_free_way.txt``
     - Two new flows read a shared bucket before either is written and both take its free way.
     - A free-way choice claims its bucket, and a lookup whose bucket is claimed while its read
       is in flight is read again.
   * - ``r2_stale_victim_copy.txt``
     - A dirty victim's write-back is issued after the engine's read of its slot, and the engine
       writes the older copy to the victim's new slot.
     - The rehome acknowledgement carries the current record, else the engine re-reads the old
       slot after the acknowledgement.
   * - ``write_through_order.txt``
     - A created record is touched and evicted, and its write-back is issued before the
       engine's write-through.
     - The engine issues the write-through before it returns the created record to the fcache.
   * - ``rehome_waiting_fill.txt``
     - A rehome arrives while the record's fill waits in its miss entry for a line, and the line
       is later installed with the old home.
     - A rehome also retargets and pins an arrived fill, and is answered with its data.
   * - ``chain_refused_vacated.txt``
     - The last victim of a chain has moved to the free way, and the rehome of the victim before
       it is refused because that record was deleted in its line. The chain ends and the last
       victim's old slot keeps its copy.
     - A chain that ends early writes an invalid record into the slot the previous move vacated.
   * - ``hazard_window_tag.txt``
     - A request passes the hazard check while the previous request of its flow is in the tag
       stage, and reads the record before that request's write-back.
     - The hazard window opens at the hazard check.

Protocol rules
--------------

Table engine
~~~~~~~~~~~~

A lookup reads both candidate buckets and searches the stash when both reads have returned. A
lookup does not issue its reads while either bucket is claimed or locked. When a claim or lock is
taken on a bucket, every lookup with a read of that bucket in flight, or with its data back but
not yet resolved, is marked stale. A stale lookup resolves nothing and is issued again once the
bucket is free, whether or not its record was found.

A lookup whose first merged request would create a record (a SYN, or any data packet with
midstream pickup enabled) and finds the record absent chooses a free way of a candidate bucket
and claims that bucket. The engine then issues the write-through of the new record (key, valid
bit and initial state) to cro_mem, returns the created record to the fcache, and releases the
claim, in that order. A lookup whose first request may not create returns "absent", the fcache
answers its requests in order, and it starts a new lookup when a creating request reaches the
head of the queue.

A re-insertion takes one stash record, the mover, at a time. It locks both candidate buckets of
the mover once they carry no claim, and reads them. If either has a free way the mover is moved
there. Otherwise it chooses a victim in those buckets and locks and reads the victim's other
bucket, which must not be locked or claimed. If that bucket has no free way, a victim in it is
chosen in the same way, up to the longest chain allowed. The attempt may be abandoned at any
step, and the locks are then released with nothing written. Every bucket of the chain stays
locked until the chain ends. The model allows two victims, the RTL eight.

Once a bucket with a free way is found, the moves are made from that end back to the mover, one
at a time. Each move sends the record's rehome and waits for its acknowledgement:

1. An acknowledgement with data supplies the record to write. The fcache has pinned the line.
2. An acknowledgement without data means the fcache holds no copy. The engine reads the old
   slot again (a victim) or the stash entry (the mover). A record with the right key is the
   record to write. An empty slot means the record was deleted and its slot is free.
3. A refused acknowledgement means the record was deleted in the fcache, whose own write-back
   will free the slot.

The record is written to its new slot before the next move. A move without a record (refused,
or deleted and written back) ends the chain, and the slot it was to fill, which the previous move
vacated, is written with an invalid record. No earlier move of the chain is made, so the mover
stays in the stash. After the mover's own move its stash entry is freed. The engine then sends
the report that its writes are issued and releases the locks.

A deleted victim could instead be skipped, letting the earlier moves go on into its slot. This
was not chosen, because a refused record's line still names that slot as its home and its later
write-back of the invalid record would erase the record moved in.

cro_fcache
~~~~~~~~~~

A request that finds an active miss entry for its record joins that entry, also after the fill
has arrived, until the queue is empty. A miss for a record that sits in the write-back buffer
waits until that write-back has been issued to cro_mem, and then sends its lookup, which cro_mem
orders behind the write. An arrived fill is held in its miss entry until a line can be replaced.
A line is not replaced while it is pinned or while its record has an active miss entry.

A rehome is handled as follows.

.. list-table::
   :header-rows: 1

   * - Record held in
     - Action
     - Acknowledgement
   * - a line, record valid
     - home set to the new slot, line pinned
     - data
   * - the write-back buffer, record valid
     - entry removed
     - data
   * - a miss entry whose fill has arrived
     - home set to the new slot, pin passed to the line at install
     - data
   * - a line or write-back entry with a deleted record
     - none (the slot is freed by its own write-back)
     - refused
   * - nowhere
     - none
     - no data

The report from the engine clears every pin. A pinned line still serves requests and may become
dirty, but it is not written back or replaced until the report arrives.

A touch on a line whose record was deleted, before the line is dropped, re-creates the record in
place and keeps the line's home. cro_fcache drops every deleted line once its deletion is written
back (:doc:`fcache`), so only the replays of merged requests still reach that case.

Lookup pipeline
~~~~~~~~~~~~~~~

A flow enters the hazard table when its request passes the hazard check and leaves it at the
record write-back, or at the tag stage if the request misses or joins a miss entry. At most one
request of a flow is inside this window.

At the hazard check a request is parked at the tail of its flow's queue if the flow is in the
window, has a request on its way from the arbiter out of the queue or the miss entry, or has
requests parked. The arbiter takes requests in this order: the next merged request of a filled
miss entry, then the head of a parking queue, then ingress. It takes a merged or parked request
of a flow only when the flow is not in the window and no other request of the flow is on its way
to the hazard check, and merged requests of a flow go before its parked ones because they are
older. A merged or parked request that finds its flow in the window is parked at the head of its
queue.

A replayed request does not join its miss entry again at the tag stage. The miss entry frees
when its queue is empty and its last replayed request has passed the tag stage. A fill may
replace a line only if no request of that line's flow is in the tag, data, tcpst or write-back
stage and the flow has no active miss entry.

The model gives every flow its own miss entry. With 64 entries shared by all flows, the arbiter
must hold ingress requests while the free miss entries do not exceed the number of requests in
the hash, hazard and tag stages. This rule was not checked.

cro_mem
~~~~~~~

The models rely only on the rules of cro_mem: a read never passes an earlier write to the same
block, and writes to one block complete in issue order. A later write may complete before an
earlier read of the same block, and requests to different blocks complete in any order. A bucket
is one 256-byte block.

What the models leave out
-------------------------

- Buckets of four ways, displacement chains longer than two victims, the probing of several
  victims' buckets at once, a full stash, and the refusal of a new flow. The second stash slot
  is never used. The filler flow F has no requests, so a chain's second victim is never cached
  and its rehome is always answered without data.
- Flow handles, generations, aging probes and timeouts. A delete request stands for any deletion.
- Miss entry exhaustion and the arbiter's other request sources (cro_frag, cro_emit, cro_age,
  cro_seg).
- In the pipeline model, creation, displacement and the write-back buffer. A record is fetched
  from and written back to DRAM in one step, which the message model checks separately.
- Data port conflicts between a fill and a write-back in the same cycle.
- Reset in mid-operation.
- Progress in the message model is checked as deadlock freedom only. The liveness check that
  every request completes runs on the pipeline model, because rumur's liveness pass made the
  message model run past five minutes.

Segment and drain model
-----------------------

``dv/murphi/seg_msg.m`` checks the protocol between the control half of cro_seg, its two store
engines, cro_mem, cro_buf and a drain slot of cro_emit. The control half handles one packet, one
drain-done report, one deletion or one RST in a step, as it does inside the flow's hazard window. Store
plans, DRAM writes, publications, the lane and the slot move in separate steps, so every order of
plan issue, drain reads and messages is explored. The model is run for both overlap policies.

Contents
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Agent
     - State in the model
   * - Ingress
     - packets of one or two bytes at any offset, on either port, with the original content or,
       over buffered bytes, a second content, and in the FIN runs packets with a FIN, with or
       without payload, and a valid RST after which the flow sends nothing; a flow is deleted at
       any time and the first flow is replaced by a new one on the same tuple in the same step
       (internal rule 5)
   * - Flow record
     - whether the direction has a lane and whether its stream began (``ctx_valid``), from which
       a deletion or RST takes its open flag
   * - cro_seg control
     - segment arrays with in-order point, segments, drain state, stop and tail leaf, dying and
       aborting flags and a queue of pending publications; the held FIN, the bytes delivered or
       queued and whether the stream has ended; a queue of stream ends ahead of the ready list;
       the shadow of every leaf word it has planned
   * - Store engines
     - one per port, each issuing its plans in creation order; a plan is a list of byte writes,
       compares and overwrites and a list of leaf-word writes, all handed to cro_mem in one step
   * - cro_mem and DRAM
     - block cells and leaf words; a write is visible to every later read once issued
   * - cro_buf
     - block and leaf pools, lowest free entry first, with the owner of every entry
   * - Lane
     - the cut-through queue, the delivered count and one side queue per direction
   * - Drain slot
     - the drain it popped, its stop, position, current leaf and its copy of that leaf; channels
       for extends, finish and drain-done

In the FIN runs every stream that began ends with end_of_stream or abort. A deletion or RST
flushes the direction's array, and the drain of its last segment carries abort unless it reaches
the held FIN. A running drain of the last segment is extended with abort. A direction without an
array, or with an array that holds only a FIN, gets a stream end without a drain when its open
flag is set. The runs without FIN model no stream end.

A byte value encodes its stream offset and content, and a freed block reads as zero. Messages that
a state does not expect (an extend or finish for another drain, a drain-done for a drain that is
not running, a pop of a drain that is not queued) are assertion failures.

Sizes
~~~~~

.. list-table::
   :header-rows: 1

   * - Item
     - Size
   * - Stream
     - 4 bytes per flow (5 in the wide run)
   * - Blocks and leaves
     - blocks of 2 bytes, leaves of 2 entries, 6 of each in the pools
   * - Segments
     - 2 per array (1 in ``seg_msg_full``), 2 arrays, and one entry more for the drain or a
       closed segment
   * - Entry range
     - 2 bytes (``RANGE``, 1 in ``seg_msg_full``), the stand-in for 1,023 blocks and 262,143
       bytes
   * - Plans
     - 3 outstanding, at most 2 bytes and 5 leaf words each
   * - Flows
     - two flows on one tuple, one direction each, on lane 0; 3 packets for the first, 1 for the
       second (the FIN runs: one flow of 4 packets)
   * - Drain slots
     - 1, with a ready list of 2
   * - Lane
     - cut-through queue of 3, side queue of 2

Four bytes and two-byte blocks are the smallest stream that holds two segments, a drain and a
merge of the draining head with the next segment. The root node is not modelled, because no
drain reads it. Its words follow the rules of the leaf words.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Property
     - Kind
     - Meaning
   * - every delivered byte is the winning stream byte
     - assertion
     - a byte reaches the scanner with the content of the first (first-wins) or last (last-wins)
       packet that stored it, or of its cut-through packet
   * - bytes are delivered in order, each once
     - assertion
     - the offsets of a direction rise by one, or jump over a gap
   * - a gap covers only bytes that were never stored
     - assertion
     - a flush skips holes and nothing else
   * - every stored byte is delivered
     - assertion
     - checked when every flow is deleted and every drain finished
   * - a compare reads the buffered byte
     - assertion
     - a compare or overwrite reads the byte the previous plan over it wrote
   * - an overlap walk reads the current index node
     - assertion
     - the leaf that leads to an overlapped byte holds every word planned for it
   * - a drain finds an entry for every byte before its stop
     - assertion
     - the leaves a slot reads list every byte up to its stop
   * - a drain reads and frees only blocks and leaves it owns
     - assertion
     - no read after free, no double free, no write by a plan into a freed block or leaf
   * - every block and every index node is freed
     - assertion
     - checked when every flow is deleted and every drain finished
   * - segments are sorted, disjoint and not adjacent
     - invariant
     - also against the in-order point and the drain's stop; a segment queued at or before the
       in-order point may start where the one before it ends
   * - an array uses at most its entries
     - invariant
     - closed segments included
   * - an entry that ends at the in-order point stays within its field range
     - assertion
     - checked at every store, except for the head of a running drain
   * - a FIN that the in-order point reaches ends the stream
     - invariant
     - FIN runs
   * - a stream ends once, and nothing of a direction follows its stream end
     - assertion
     - FIN runs
   * - every accepted byte is delivered before the stream end
     - assertion
     - FIN runs; checked when the stream ends
   * - a stream end reaches the scanner only for a stream that began
     - invariant
     - FIN runs; a stream end follows a cut-through packet with payload or a drain of its
       direction
   * - a stream end reaches the scanner
     - assertion
     - FIN runs; every stream that began has ended, checked when every flow is deleted and every
       drain finished
   * - deadlock
     - rumur
     - every state has a successor; the state in which everything is finished restarts the model

Cover properties confirm a merge while the head segment drains, an ignored drain-done, a compare
waiting for an earlier plan, a drain waiting for a burst in the side queue, a dying array draining
while the new flow runs, and an extend merged into a queued drain. The later covers are a closed segment queued behind the
drain, in-order bytes skipped because every entry is used (``seg_msg_full``), a drain that ends the
stream, a stream end without a drain, a cut-through packet that ends the stream, an array that
holds only a FIN, a drain that ends the stream with abort, an abort without a drain, a deletion
that waits for the dying table and a drain that waits in a full spill queue. A cover that belongs to
runs of another kind is written to hold trivially in the others, so rumur's hit counts are no
measure of coverage and are not reported.

Rules
~~~~~

The following rules are part of the specification of cro_seg and its store engines. The model
checks them as stated.

1. A drain is pushed to its ready list, and an extend is sent to a slot or merged into a queued
   drain, only once every store plan of its direction created before it has issued. This also
   holds for a drain that has no plan of its own, such as one created by a cut-through fill or a
   flush. Because plans of one direction are reported in creation order, waiting for the
   direction's newest plan is enough.
2. A store engine hands a plan's writes to cro_mem only once the direction's previous plan, if it
   came on the other port, has issued. This holds for node words as well as for payload, because
   two appends of one direction on different ports rewrite the same leaf header and tail entry.
   Plans of one port need no wait, as cro_mem keeps the order of one client's writes to a block.
3. The root and leaf reads that find overlapped bytes, the compare and the overwrite wait in the
   same way (internal rule 4), so a look-up never sees index words or bytes that an earlier plan
   has yet to write.
4. cro_seg compares a drain-done report with its own stop, which includes appended bytes not yet
   published. A report behind that stop is ignored, so a slot is never finished while a plan
   still writes into its tail block.
5. A slot takes an extend from the moment it pops the drain. Before the drain starts, the extend
   only moves the stop, because the first leaf is read at the start.
6. An in-order packet that overlaps the head segment is stored, not cut through, and the head
   segment then becomes the drain. Only a fill that ends exactly at the head segment is cut
   through.
7. A store that would take the segment ending at the in-order point past its field range closes
   that segment. Its bytes start a new segment at the in-order point behind it, or join the
   segment after the point that they reach, and the new segment drains without a gap once the
   closed one has finished. With every entry used, the in-order bytes are skipped with a gap
   marker.
8. A packet with a FIN at f is refused, and changes nothing, while its direction holds a byte at
   f or later or a FIN after f.
9. Whichever way the in-order point reaches a held FIN, the stream ends there, once.
10. A FIN without payload held out of order gives its direction a segment array, which stays
    while the FIN is held and the stream has not ended. A deletion or RST that finds the array
    with no segment and no drain sends a stream end only when its open flag is set, as it does
    for a direction without an array. A direction that never began its stream therefore gets no
    stream end.

Results
~~~~~~~

The runs below are made by ``dv/murphi/run.sh seg_msg`` on a shared eight-core machine under
load from other builds, with times that do not include compiling the generated C. The whole
script took about 23 minutes there, most of it compiling. The passing runs use two verifier threads.
Each old variant is a copy of the model with one rule switched off and is run with one thread, so
that it stops at the shortest failing trace, which is the one kept as a counterexample. It must
fail with the property named.

.. list-table::
   :header-rows: 1

   * - Run
     - Variant
     - Result
     - States
     - Time
   * - seg_msg
     - all rules, last-wins
     - passes
     - 2,523,710
     - 41 s
   * - seg_msg_first
     - all rules, first-wins
     - passes
     - 2,336,508
     - 40 s
   * - seg_msg_wide
     - all rules, last-wins, a stream of 5 bytes
     - passes
     - 7,844,659
     - 148 s
   * - seg_msg_fin
     - all rules with FIN packets, one flow of 4 packets
     - passes
     - 4,066,273
     - 68 s
   * - seg_msg_full
     - as ``seg_msg_fin`` with a range of 1 byte and 1 segment, so closed segments fill every entry
     - passes
     - 3,668,582
     - 57 s
   * - seg_msg_pub0
     - ``PUBLISH`` 0, published at the operation
     - fails "a drain finds an entry for every byte before its stop"
     - 10,267
     - below 1 s
   * - seg_msg_pub1
     - ``PUBLISH`` 1, published once the operation's own plan has issued
     - fails "a drain finds an entry for every byte before its stop"
     - 40,759
     - 1 s
   * - seg_msg_pub3
     - ``PUBLISH`` 3, pushes as rule 1, an extend after its own plan
     - fails "a drain finds an entry for every byte before its stop"
     - 1,155,688
     - 40 s
   * - seg_msg_norule4
     - ``FIX_RULE4`` false
     - fails "a compare reads the buffered byte"
     - 11,390
     - below 1 s
   * - seg_msg_nodeorder
     - ``FIX_NODE_ORDER`` false
     - fails "a drain finds an entry for every byte before its stop"
     - 584,960
     - 18 s
   * - seg_msg_nowalk
     - ``FIX_WALK`` false
     - fails "an overlap walk reads the current index node"
     - 60
     - below 1 s
   * - seg_msg_noside
     - ``FIX_SIDE`` false
     - fails "bytes are delivered in order, each once"
     - 182,600
     - 4 s
   * - seg_msg_nogen
     - ``FIX_GEN`` false
     - fails "drain-done is for a running drain"
     - 441,009
     - 14 s
   * - seg_msg_nodying
     - ``FIX_DYING`` false
     - fails "every block is freed"
     - 8,482
     - 1 s
   * - seg_msg_noclose
     - ``FIX_CLOSE`` false, rule 7 off
     - fails "an entry that ends at the in-order point stays within its field range"
     - 31
     - below 1 s
   * - seg_msg_nofinwindow
     - ``FIX_FIN_WINDOW`` false, rule 8 off
     - fails "every accepted byte is delivered before the stream end"
     - 1,194
     - below 1 s
   * - seg_msg_nofinend
     - ``FIX_FIN_END`` false, rule 9 off
     - fails "a FIN that the in-order point reaches ends the stream"
     - 331
     - below 1 s
   * - seg_msg_noopen
     - ``FIX_OPEN`` false, rule 10 off
     - fails "a stream end reaches the scanner only for a stream that began"
     - 10,945
     - 1 s
   * - seg_msg_admit
     - admission alone (``ADMIT``), the dying table and the spill queue of one entry
     - passes
     - 230
     - below 1 s
   * - seg_msg_dyingroom
     - as ``seg_msg_admit`` with ``FIX_DYING_ROOM`` false
     - fails with a deadlock
     - 21
     - below 1 s
   * - seg_msg_spillroom
     - as ``seg_msg_admit`` with ``FIX_SPILL_ROOM`` false
     - fails with a deadlock
     - 7
     - below 1 s

The run with a stream of five bytes is the only one in which an append fills a leaf and
continues in a new one.

Counterexamples
~~~~~~~~~~~~~~~

Each counterexample is kept in ``dv/tests/cases/murphi/`` as the sequence of packets, plan issues
and slot steps that fails, for the directed tests of cro_seg.

.. list-table::
   :header-rows: 1

   * - Case
     - Failing sequence
     - Rule
   * - ``seg_push_before_issue.txt``
     - A stored in-order packet becomes a drain, which is pushed and read before its plan issues.
     - 1
   * - ``seg_flush_push_order.txt``
     - The flush of a deleted flow pushes its drain while the plan that stored the segment is
       outstanding.
     - 1
   * - ``seg_merge_extend_order.txt``
     - An append on port 1 merges the draining head with a segment whose plan on port 0 is
       outstanding, and the extend is sent when the append's own plan issues.
     - 1
   * - ``seg_node_word_order.txt``
     - Two plans of one direction on different ports issue out of order, and the older copy of a
       leaf entry lands last.
     - 2
   * - ``seg_walk_stale_node.txt``
     - An overlap look-up reads a leaf whose words an outstanding plan has yet to write.
     - 3
   * - ``seg_rule4_overwrite_order.txt``
     - A last-wins compare on port 1 passes an overwrite of the same byte on port 0.
     - 3, internal rule 4
   * - ``seg_side_queue_start.txt``
     - A drain starts while the cut-through packet before it waits in the side queue.
     - internal rule 1
   * - ``seg_done_generation.txt``
     - A deleted flow's drain-done is applied to the new flow on the same tuple.
     - drain-done matched by generation
   * - ``seg_dying_array.txt``
     - A deleted flow's array is freed while its drain waits to be pushed, and the drain's block
       and leaf are never freed.
     - dying arrays
   * - ``seg_extend_before_start.txt``
     - An extend reaches a slot that has popped its drain and waits for the cut-through count.
     - 5
   * - ``seg_close_field_range.txt``
     - In-order byte 0 on port 1 is stored and its drain waits for the plan, then bytes 1 and 2
       on port 0 extend the waiting entry past its range.
     - 7
   * - ``seg_fin_below_held.txt``
     - Byte 1 is stored out of order, then byte 0 arrives with a FIN at 1 and ends the stream
       before byte 1.
     - 8
   * - ``seg_fin_reached_cut.txt``
     - A FIN without payload is held at 1, then byte 0 without a FIN is cut through and the stream
       never ends.
     - 9
   * - ``seg_delete_held_fin_only.txt``
     - A FIN without payload is held out of order at 1, which gives the direction an array, and
       the flow is deleted before anything of the direction is cut through or drained. The
       deletion sends a stream end for a stream that never began. A valid RST in place of the
       deletion fails in the same way.
     - 10

The first draft of the model took extends only in a running slot and failed with
``seg_extend_before_start.txt``. The side queue, generation and dying-array cases restate
internal rule 1 and the deletion rules of :doc:`interface`, and are kept as regression runs.

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

- Root nodes, refused reservations, quota and pressure flushes other than the flushes at
  deletion and RST, reassembled datagrams, and skip in a drain's first entry. FIN, RST and
  stream ends are modelled in the FIN runs only, on one flow, because with two flows the model
  passed 15 million states within its five minutes.
- Packets refused out of window, and the in-order FIN without payload of a direction that has
  no lane. Neither changes cro_seg, so neither is generated.
- The wrap of an entry's fields. With rule 7 off, an entry that grows past the range is flagged.
- The exact close bound of cro_seg. The model closes only a segment whose drain is waiting or
  queued, or a closed segment queued behind the drain, while cro_seg also closes the head of a
  running drain that a merge would take past the bound. The model queues a stream end behind a
  cut-through packet that reaches a held FIN, where cro_seg ends the stream on the packet's own
  notice. Dispatch's offer of a data operation only while cro_seg has room for its stream end
  (``data_room``) is not modelled.
- More than one direction per flow, a second lane and more than one drain slot. The lane that
  a stream end is sent on is therefore not checked.
- Reads in flight in a slot. A slot reads a byte and delivers it in one step, and frees a block
  as soon as its last byte is delivered, which is the earliest the protocol allows.
- The coupling of the ring read-out between cut-through and store payload of one port.
- The pipelines inside the control half and the store engine. The control half's read and write
  of a segment array fall inside the flow's hazard window, which ``flow_pipe`` checks.
- Wrap of sequence numbers and of the cut-through count.

Plan order model
----------------

``dv/murphi/seg_plan.m`` checks the order in which the plans of one direction reach the run
stages of the two store engines. A plan's payload comes either with its packet on the store
stream of its port or, for a reassembled datagram, late from the datagram job of its port, whose
chain is read only once the plan named by ``after`` is done. Each plan writes the leaf header of
the direction's tail leaf, which is the data the model checks. Plans are made one at a time in
creation order, and each names the one before it as ``after``.

Contents
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Agent
     - State in the model
   * - Plan builder
     - plans of one direction, each a packet or a datagram on either port; a datagram's job is
       queued in its port's queue of jobs when its plan is made
   * - Store stream
     - the packets of a port in creation order; the first enters the payload buffer while there
       is room, and only if it is older than the port's pending datagram
   * - Datagram loader
     - one job at a time per port; once its ``after`` plan is done and the buffer has room, the
       datagram is placed in the buffer in one step
   * - Payload buffer and head stage
     - a queue of plans per port; the head stage takes plans in buffer order, and a taken plan is
       marked as held by the engine (``mine``)
   * - Run stage
     - starts the oldest taken plan once its ``after`` plan is done or held by the engine, writes
       the leaf header in the same step and reports the plan issued later
   * - Leaf header
     - the plan that wrote it last

The pending datagram of a port is the job in its loader or, if the loader is idle, the oldest job
in its queue. Plans that have issued have their port undefined.

Sizes
~~~~~

.. list-table::
   :header-rows: 1

   * - Item
     - Size
   * - Plans
     - 3 of one direction (6 in the long run), then all are issued and the model restarts
   * - Ports
     - 2
   * - Payload buffer
     - 2 plans per port

Three plans on two ports are the smallest set in which a packet follows a datagram of the other
port that itself follows a datagram of the packet's port.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Property
     - Kind
     - Meaning
   * - the leaf header is written in creation order
     - assertion
     - a plan writes the leaf header only after its ``after`` plan has written it
   * - a plan is in the buffer of its own port
     - invariant
     - no plan enters the other engine
   * - deadlock
     - rumur
     - every state has a successor; the state in which every plan has issued restarts the model

Cover properties confirm that a packet waits behind its port's datagram, that a datagram waits
for a plan of the other port, and that a plan may start at once behind its ``after`` plan.

Rules
~~~~~

The run stage starts a plan without overlap items at once when its ``after`` plan has been taken
by the same engine. This is correct only while the plans of a port reach its buffer in creation
order, which the following rules ensure.

1. A packet on a port's store stream whose plan is younger than the port's pending datagram waits
   at its first beat. Older packets go on, because the datagram may wait for one of them.
2. Datagram jobs are queued per port. With one queue for both ports, a port cannot see its own
   datagram while one of the other port is at the head, and a younger packet passes it.
3. A datagram's job is in its port's queue before any younger plan's packet can reach the store
   stream. The job is pushed when the plan builder writes the datagram's plan head, and a
   younger packet is read out to the store stream only after its own plan has been committed.

With rule 1, a datagram whose ``after`` plan is done finds no plan of its direction in its port's
buffer, so no run reaches a datagram that waits for buffer room.

Results
~~~~~~~

The runs are made by ``dv/murphi/run.sh seg_plan``. Passing runs use two verifier threads and
each old variant one thread. Every run takes less than a second except the long run.

.. list-table::
   :header-rows: 1

   * - Run
     - Variant
     - Result
     - States
     - Time
   * - seg_plan
     - all rules
     - passes
     - 964
     - below 1 s
   * - seg_plan_long
     - all rules, 6 plans
     - passes
     - 174,877
     - 2 s
   * - seg_plan_wait
     - all rules, the run stage waits for every ``after`` plan to be done (``AT_ONCE`` false)
     - passes
     - 964
     - below 1 s
   * - seg_plan_noorder
     - ``FIX_ORDER`` false
     - fails "the leaf header is written in creation order"
     - 1,046
     - below 1 s
   * - seg_plan_noorderwait
     - ``FIX_ORDER`` and ``AT_ONCE`` false
     - fails with a deadlock
     - 1,163
     - below 1 s
   * - seg_plan_noqueue
     - ``FIX_QUEUE`` false
     - fails "the leaf header is written in creation order"
     - 973
     - below 1 s
   * - seg_plan_latejob
     - ``JOB_AT_HEAD`` false
     - fails "the leaf header is written in creation order"
     - 1,658
     - below 1 s

No counterexample was found against the rules as they stand.

Counterexamples
~~~~~~~~~~~~~~~

The cases are kept in ``dv/tests/cases/murphi/``. In the cro_seg store engine testbench, the
first two shapes are those of ``datagram_order``, which also places a packet behind a datagram of
the other port that follows a datagram of the packet's port, and the shape of the third is that of
``datagram_queue``. The job queues are played by the testbench, so ``datagram_queue`` checks the
order hold of the engine while the port's datagram waits for the other port, and not the queues
of the plan table.

.. list-table::
   :header-rows: 1

   * - Case
     - Failing sequence
     - Rule
   * - ``seg_plan_packet_passes_datagram.txt``
     - A packet behind a datagram of its port enters the buffer first, and starts at once when
       both have been taken.
     - 1
   * - ``seg_plan_datagram_behind_packets.txt``
     - Two packets behind a datagram fill their port's buffer and wait for it, while the datagram
       waits for room.
     - 1
   * - ``seg_plan_shared_job_queue.txt``
     - A packet on port 1 passes the datagram of its port, which is queued behind a datagram of
       port 0.
     - 2
   * - ``seg_plan_late_job.txt``
     - A packet enters the buffer before the job of the older datagram is queued.
     - 3

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

- Other directions. Their plans share the buffers and run stages but name no plan of this
  direction as ``after``.
- Overlap items and ``ITEM_COPY``, whose plans always wait for ``after`` to be done.
- Payload sizes, the buffer room in beats, the packet queue of 16 and the admission bound of 8
  datagrams. The buffer holds whole plans.
- The chain read, the skip of the first bytes and the freeing of the chain.
- The write queue and cro_mem. A plan's leaf-header write is visible at its start, and the
  engine's later writes keep their order.
- Plan sequence numbers and their wrap. Ages are compared by creation index, which stands for the
  ring distance from ``plan_oldest``.
