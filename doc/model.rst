Flow record protocol models
===========================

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

A touch on a line whose record was deleted re-creates the record in place and keeps the line's
home, because that slot still holds the old record in DRAM until the line is written back.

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
