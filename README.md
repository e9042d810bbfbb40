# Cromer-TRE

Cromer-TRE is a TCP stream reassembly engine for a 2 x 100GbE inline intrusion-prevention
appliance, written in SystemVerilog for one 384 MHz clock. It parses both ingress ports, tracks
flows in a DRAM cuckoo table behind an 8K-record cache, passes every packet through unchanged with
its flow ID and a reason code, and delivers each TCP direction to the scanner as one in-order byte
stream whose bursts start with the direction's saved scanner context or a replay of its last
delivered bytes.

```
 s0_rx --> cro_parse[0] --ring--> m0_pt                      cro_csr <--> s_csr, irq
 s1_rx --> cro_parse[1] --ring--> m1_pt
              | descriptors  ^ verdicts   | stored payload
              v              |            v
 cro_flow --> cro_fcache --> cro_tcpst --> dispatch --> cro_seg ----> cro_buf
 arbiter,     record cache,  tcp state,       |         segment       blocks, nodes,
 hashes,      miss entries   windows          |         arrays, store arrays, quotas
 hazards,                                     v         plans, drains
 table engine          cro_emit lane 0 / 1: cut-through and drain slots --> m0_scan / m1_scan
 cro_age: time base,   contexts, replay                                <-- s0_ctx / s1_ctx
 sweep, largest flows
 cro_frag: fragments from both parsers --> datagrams in pool blocks --> lookup request slot
 every DRAM access --> cro_mem --> m0_axi / m1_axi
```

The specification is in `doc/` (start at `doc/index.rst`). `doc/interface.rst` gives the ports,
registers, ordering rules and DRAM map, each unit has a chapter of its own, `doc/model.rst`
describes the model-checked flow-record and segment protocols, `doc/verification.rst` the
testbenches and the test plan, and `doc/synthesis.rst` the synthesis flow. The C register header
is `include/cro_tre_regs.h`. The top level is `cro_tre` (`rtl/cro_tre.f`).

## Features

| Feature | State |
|---|---|
| Ingress parsing: Ethernet with up to two VLAN tags, IPv4 with options, IPv6 with hop-by-hop, routing (final destination of type 0 and segment routing headers in the pseudo-header), destination-options and fragment headers, TCP options, IPv4 and TCP checksums, IPv6 address digest, overlap-policy lookup (cro_parse) | built, unit and top-level tests |
| Packet ring, slot table, verdict-order read-out and pass-through with flow ID and reason code | built, unit and top-level tests |
| Bypass of non-TCP, MAC-error, bad-checksum, malformed, unsupported, routed-with-segments-left and oversize frames | built, unit and top-level tests |
| Flow table: keyed Toeplitz hashes, 4-way cuckoo buckets in DRAM, 64-entry stash, bucket claims, displacement chains of up to eight victims with a rehome on every move, clear sweep, flow IDs with generations (cro_flow) | built, unit and top-level tests |
| Record cache: 8K records, 4-way write-back, 64 merging miss entries, hazard table (cro_fcache, cro_flow) | built, unit tests including every Murphi counterexample |
| TCP state per direction, windows with scale up to 14 across the 2^32 wrap, PAWS, RST validation, midstream pickup, expiry on access, lane bound by the first payload-carrying packet (cro_tcpst) | built, unit and top-level tests |
| DRAM access: two AXI4 ports, per-block read-after-write order, write coalescing, 128 reads in flight (cro_mem) | built, unit tests |
| Scanner lanes: cut-through delivery, context mode with open-burst continuation, replay mode, context slots behind a 256-entry cache with a prefetch for every notice, sixteen drain slots per lane with quantum rotation (cro_emit) | built, unit and top-level tests |
| Out-of-order buffering: segment arrays of eight segments behind a 32-line cache, the five fill cases, two-level segment index, store plans and store engine with overlap compare, first-wins and last-wins, ready lists with DRAM spill, drains with extend and finish, flushes, dying arrays (cro_seg) | built and connected, unit and top-level tests; see known issues for the open cases |
| Block pool: 256-byte blocks, index nodes and segment arrays behind DRAM free stacks, 512-pointer block cache with spill and refill hysteresis, all-or-nothing reservations, per-direction quota, gauges and pressure (cro_buf) | built and connected, unit tests, bounded proofs |
| IP fragment reassembly: 4,096 datagrams behind two-choice tags and a stash, 512-byte DRAM descriptors, payload placed by offset in pool blocks, leaf chains for the lookup (cro_frag) | built and connected, unit and top-level tests; reassembled datagrams are not yet delivered (see known issues) |
| Aging: time base, background sweep with probes, largest-flow tracker with pressure flush (cro_age) | built and connected, unit and top-level tests |
| Registers, 64-bit counters, event queue and interrupt (cro_csr) | built, unit and top-level tests |

## Running

The test command is `make ci`. It runs `make lint`, `make test`, `make elab` and `make mutants` in
that order and stops at the first failure. `.ci/run` installs what these need (Debian packages, and
the Python packages of `requirements-dv.txt` in a virtual environment under `build/`) and then runs
`make ci`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang with all warnings on every build of `rtl/builds.txt` |
| `make test` | every cocotb and model test under `dv/tests` (cocotb 2.1, Verilator 5, random initial state, assertions on) |
| `make elab` | Yosys reads each build, and the proof configurations of `rtl/proof_builds.txt`, and fails on latches, combinational loops, undriven or multiply driven nets |
| `make mutants` | the deliberate one-line test bugs of `dv/mutants/mutants.tsv` enabled in CI, each on a copy of the tree |
| `make model` | the Murphi models of the flow-record protocol and of the segment and drain protocol (`dv/murphi`, outside CI) |
| `make mutants-prove ID=<id> [HARNESS=<file> NOMATCH="<nets>" DEPTH=<n>]` | an eqy equivalence proof of a surviving mutant, optionally inside a harness that uses the mutated module's outputs as its parent does (outside CI) |
| `make formal` | SymbiYosys proofs on cro_buf with 16 numbers per kind (`dv/formal`, outside CI): answers and decisions proved, block ownership bounded to 13 cycles |
| `make measure` | the measured targets at full length (line rate at 0%, 5% and 10% out of order, block fill, the scattered-pool drain, the 2^10 and 2^12 table fills), figures in `build/results/` (outside CI) |
| `make sram` | macros and on-chip SRAM bits per unit from an elaboration of `cro_tre` with the RAM macros (outside CI, a few seconds) |
| `make synth [BLACKBOX="<unit> ..."]` | Yosys and the OpenROAD flow synthesize `cro_tre` for ASAP7 with the RAMs on fakeram macros, OpenSTA times it at the slow corner, and a report gives cells, SRAM bits and worst slack per unit (outside CI, `doc/synthesis.rst`) |

`make coverage` and `make pnr` are not set up yet and fail with a message saying so.

## Measured results

The top-level and unit figures below were read from the logs and from `build/results/` of runs of
`python -m pytest dv/tests` on this tree with seed 12345, the top-level tests being run again after
the last change, except where the test column names another command. The two `make measure` rows
of the out-of-order line rate and the 256-flow block fill were read from full-length runs of those
two tests with seed 12345 on an earlier merge of this release with the same cro_seg, cro_buf and
cro_emit; the rest of `make measure` was not run on this release.

| Figure | Target | Measured | Test |
|---|---|---|---|
| First payload byte at the scanner after an in-order packet's last beat, record and context slot cached | 48 cycles | 44 cycles | `dv/tests/top/test_top.py::test_latency` |
| The same with the context slot missing | reported only | 161 cycles | `dv/tests/top/test_top.py::test_latency` |
| Ingress backpressure at 100 Gb/s on both ports, 0% out of order, frames of 65 to 1,518 bytes, 1,024 flows, 120-cycle DRAM | none | none (0.516 and 0.511 beats per cycle accepted) | `dv/tests/top/test_top.py::test_line_rate` |
| The same with 5% of the data frames sent late (120 of 2,400, 171 classed out of order) | none | none (0.507 and 0.515 beats per cycle accepted) | `make measure` (`dv/tests/top/test_top.py::test_line_rate_out_of_order[5]`, 1,200 frames per port) |
| The same with 10% of the data frames sent late (240 of 2,400, 305 classed out of order) | none | not met: 1,440 and 1,723 backpressure cycles in 30,734 (0.498 and 0.493 beats per cycle accepted) | `make measure` (`dv/tests/top/test_top.py::test_line_rate_out_of_order[10]`, 1,200 frames per port) |
| Allocated block bytes holding payload, segments uniform from 64 to 1,460 bytes, one to eight holes per flow | at least 80% | 85.5% over 256 flows (3,965 blocks, 597,504 index-node bytes and 65,536 segment-array bytes beside them); 85.5% over the 48 flows of `make test` | `make measure` (`dv/tests/top/test_top.py::test_block_fill`) |
| One direction drained from a scattered pool at the top level, 120-cycle DRAM | lane rate | 0.736 beats per cycle | `dv/tests/top/test_top.py::test_scattered_pool_single_connection` |
| Worst in-order latency of other flows, last beat to first byte at the scanner, while about 1 MiB of drains (five directions of 210,100 bytes) runs on their lane | reported only | 96 cycles (median 52 over 139 packets) | `dv/tests/top/test_top.py::test_latency_during_drains` |
| One direction drained from consecutive and from scattered blocks in the lane alone, 64 KiB and 1 MiB | lane rate | 0.976 and 0.969 of the lane rate | `dv/tests/unit/emit/test_emit.py::test_emit` (drain_single) |
| One-block drains started per lane, 120-cycle DRAM | 14.7 million a second (10% of 65-byte frames late) | 19.6 and 19.8 million a second (lanes 0 and 1) | `dv/tests/unit/emit/test_emit.py::test_emit` (drain_start_rate) |
| Worst in-order latency on the cut-through queue while a 1 MiB drain runs | reported only | 45 cycles | `dv/tests/unit/emit/test_emit.py::test_emit` (drain_rotation) |
| Lane throughput over 1,024 directions with context-cache misses, frames of 65 to 1,518 bytes, 65 to 200 bytes and 65 bytes, context and replay mode | line rate | line rate, no stall | `dv/tests/unit/emit/test_emit.py::test_emit` (directions_1024, directions_1024_short_frames, directions_1024_65_byte_frames) |
| Scanner-lane stall cycles for one direction's 65-byte and 600-byte trains, context returned after 20 and 100 cycles | 0 | 0 | `dv/tests/unit/emit/test_emit.py::test_emit` (single_direction_trains) |
| On-chip SRAM in RAM macros | at most 6 Mbit | 7,744,384 bits, not met (see Synthesis) | `make sram` |
| Block pointers popped and freed per cycle, one client with one free a cycle | 1 each | 1.000 and 1.000 | `dv/tests/unit/buf/test_buf.py::test_buf` (sustained_rate) |
| Block-stack DRAM transfers over 1,012 alternating allocations and frees | no thrash | 1 | `dv/tests/unit/buf/test_buf.py::test_buf` (alternating_without_thrash) |
| Lookup requests accepted per cycle on record-cache hits, both ports | 1 | 1.000 | `dv/tests/unit/lookup/test_lookup.py::test_lookup` (sustained_hits) |
| Flow-table load reached with no refusal, 2^10 and 2^12 buckets, SYNs paced to the stash | 95.4% | 95.4% at both sizes, no refusal, every flow found again | `make measure` (`dv/tests/unit/lookup/test_lookup.py::test_table_fill`; `make test` runs the 2^10 table only) |
| Flow-table load at the first refusal, 2^10 and 2^12 buckets, same pacing | reported only | 98.4% (2^10), 96.5% (2^12) | `make measure` (`dv/tests/unit/lookup/test_lookup.py::test_table_fill`) |
| Single-beat DRAM reads per cycle per port at a 120-cycle latency | about 1 | 0.977 and 0.966 | `dv/tests/unit/mem/test_mem.py::test_mem` |
| Ingress stall cycles for back-to-back 65-byte frames on one port | 0 | 0 | `dv/tests/unit/parse/test_parse.py::test_parse` (line_rate_test) |

The two flow-table figures and the lane-alone drain and rotation figures were read from runs of
`python -m pytest dv/tests/unit/lookup` and `dv/tests/unit/emit` with the same seed, outside
`.ci/run`.

### Synthesis

The cro_parse rows below were read from one run of `make synth BLACKBOX="cro_flow cro_fcache
cro_tcpst cro_emit cro_mem cro_csr cro_age cro_age_sweep cro_age_track cro_seg cro_buf"`, which
synthesizes both parser instances alone (`doc/synthesis.rst`), and the cro_buf row from the same
command with `cro_parse` in place of `cro_buf`. Both runs were made before the last merge of this
release, on a tree without cro_frag and before one line of `cro_parse_readout.sv` (the gap flag of
the payload metadata) changed; they have not been repeated. The cro_tcpst, cro_mem, cro_csr and
aging rows were read from one run of `make synth BLACKBOX="cro_parse cro_flow cro_fcache cro_emit
cro_seg cro_buf cro_frag"` on this release, and the cro_emit row from `make synth
BLACKBOX="cro_parse cro_flow cro_fcache cro_tcpst cro_mem cro_csr cro_age cro_age_sweep
cro_age_track cro_seg cro_buf cro_frag"` on this release before the last change of its drain ring
and packet count. Paths from and to the units left out are not timed.
Cells are counted after mapping onto ASAP7 RVT cells, and slack is the worst setup slack at the slow
corner (WC) on the netlist before placement, at a clock period of 2,604 ps. Macros and
SRAM bits come from `make sram` on this tree, which counts the macros of the elaborated design as
`make synth` does.

| Unit | Cells | Macros | SRAM bits | Worst slack (ps) | Failing endpoints |
|---|---|---|---|---|---|
| cro_parse, port 0 | 329,341 | 124 | 424,448 | 683.6 | 0 of 57,007 |
| cro_parse, port 1 | 331,673 | 124 | 424,448 | 682.7 | 0 of 57,007 |
| cro_flow | not synthesized | 82 | 162,688 | not timed | |
| cro_fcache | not synthesized | 144 | 4,548,096 | not timed | |
| cro_emit | 584,408 | 152 | 625,664 | -1,357.9 | 7,284 of 68,527 |
| cro_seg | not synthesized | 224 | 679,168 | not timed | |
| cro_buf | 111,760 | 12 | 17,664 | 1,085.9 | 0 of 21,102 |
| cro_frag | not synthesized | 42 | 815,104 | not timed | |
| cro_mem | 167,444 | 26 | 38,272 | 673.0 | 0 of 21,125 |
| cro_tcpst | 15,023 | 0 | 0 | 1,943.0 | 0 of 6,794 |
| cro_csr | 209,030 | 0 | 0 | 1,272.9 | 0 of 32,904 |
| cro_age | 908 | 0 | 0 | 2,152.4 | 0 of 88 |
| cro_age_sweep | 4,821 | 6 | 8,832 | 1,643.0 | 0 of 1,156 |
| cro_age_track | 23,989 | 0 | 0 | 1,659.7 | 0 of 3,946 |
| Total | | 936 | 7,744,384 | | |

The total SRAM is 1,744,384 bits over the 6,000,000-bit target. No run of the whole design has
finished on this release.

## Known issues

Each failing check below stays in the test suite as an expected failure (pytest `xfail` with
`strict=True`), so it does not fail CI, and a fix shows up as an unexpected pass. The rows R22 to
R30 are described in `doc/design_review.rst`, and the cases of the out-of-order path are kept with
their stimulus in the unit and top-level tests named.

| Issue | Reason |
|---|---|
| Reassembled datagrams are not delivered (`test_top.py::test_fragment_delivery`, and `test_top_frag.py`: `test_frag_orders`, `test_frag_drops`, `test_frag_size_limit`, `test_frag_timeout`, `test_frag_placement`, `test_frag_full_pool`, `test_frag_reset_in_traffic`, and `test_frag_open_4096` under `make measure`) | cro_seg does not handle `SEG_DATAGRAM`: it answers with the record unchanged, so the datagram's direction keeps a hole, and dispatch returns the chain to cro_frag, which frees it. Pass-through, the fragment counters and events and the blocks of open datagrams match the model in these tests |
| A reassembled datagram whose lookup deletes the old flow (expiry with a recreate) is not stored | its one segment operation is the deletion; the chain is returned and its bytes are skipped |
| Pass-through stops once 24 flows with open streams are deleted on access and new flows need their handles (`test_top_age.py::test_age_abort_beats`, `::test_age_abort_beats_abort`) | not analysed; a deletion of a flow with an open stream holds the handle until its abort drain finishes, and dispatch completes nothing while it waits for a handle, so this is the likely cause. The same wait can stop the lookup pipeline for a recreate behind its own deletion when the handle stack is empty |
| Every `EVENT_PRESSURE_FLUSH` is raised twice, and the first pressure flush can pick a direction smaller than the largest tracked one (`test_top_age.py::test_age_pressure_largest`, `::test_age_pressure_arrays`) | not analysed |
| A pressure flush of a tracker entry whose flow was deleted and whose key now belongs to a newer flow flushes the newer flow | cro_tcpst does not compare the flow ID of a flush with the record's |
| The random unit bench of cro_seg fails in `serial_seed_13` (`dv/tests/unit/seg/test_seg_random.py::test_seg_random`; the random seeds pass) | after the deletions at the end of the run, stream ends on both lanes are never finished and their handles stay held; not analysed |
| Some runs of reordered traffic with blocks behind several holes leave directions that are never drained after their holes fill, with their arrays, blocks and nodes held; seen in `test_block_fill` on one build of this release and not with seed 12345 on the final tree | timing-dependent, not bisected |
| The owed gap marker of a direction without a segment array is kept in bit 0 of its `seg_ptr` while `seg_valid` is clear, a direction keeps its array while it owes a gap, `STAT_GAP_BYTES` counts one byte too many for such a gap, and a FIN on a refused in-order packet is dropped with its bytes, so that stream ends without end_of_stream | the 512-bit record has one spare bit; the rest of the rule in `doc/interface.rst` ("Buffering and overlaps") is not yet built |
| Cut-through beats that carry a gap add nothing to `STAT_GAP_BYTES` | the payload metadata has no gap length |
| Line rate is not met at 10% out of order: 1,440 and 1,723 backpressure cycles in 30,734 (`make measure`, `test_line_rate_out_of_order[10]`) | the segment-array cache (32 lines, 8 fetch slots) is too small for the live arrays (R26) |
| On-chip SRAM is 7,744,384 bits in macros, over the 6 Mbit target (`make sram`, R25) | the record cache takes 4.55 Mbit; the store payload buffers, plan rings, drain read rings and cro_frag's tags (815 kbit) were not in the budget |
| A segment's root can fill at 61 blocks, and the direction is then flushed with a gap (R30) | a merge packs a one-leaf segment behind the tail leaf and a prepend to a one-leaf segment goes in front of its entries, but a prepend to a segment of more than one leaf adds a leaf, because the segment array keeps only the last leaf's entry count; merges of three or more segments in one packet are not packed |
| A packet that straddles the in-order point set by its own quota flush is refused rather than trimmed | not yet built |
| The cro_seg unit testbench drives the control half with a stand-in for the store engine; the two halves run together only at the top level | the store engine has a unit testbench of its own (`dv/tests/unit/seg_store`) |
| The top-level bench walks only arrays written back to DRAM when it checks block ownership; arrays held in the 32-line cache are not walked | the walk reads the DRAM image |
| The top-level scanner model does not flag a context beat marked fresh where a context was owed, and the record's saved-context flag is wrong for an in-order store that is then refused on a direction that never had a burst, and for a datagram that was never delivered | found in review, no test covers them |
| A drain whose direction has left the context cache waits at the ring head for its slot read when its slot flag is set, and the drains behind it wait too | the ring is read in order and drains do not prefetch their context |
| One direction drains at 0.976 (64 KiB) and 0.969 (1 MiB) of the lane rate in the lane alone at a 120-cycle DRAM latency, and at 0.736 beats per cycle at the top level from a scattered pool | the 128-beat read ring holds about 32 block reads against a loop of about 132 cycles |
| cro_frag handles one fragment at a time, about 80 cycles a fragment at a 40-cycle DRAM latency, a port's read-out waits at a fragment until cro_frag takes its payload, and the lookup pipeline takes at most four reassembled datagrams at a time | the descriptor under work is read, changed and written back whole, and cro_flow holds four datagram descriptors, because parked and replayed requests are rebuilt without one |
| cro_frag's tags, stash and free list take about 414 kbit, against about 200 kbit planned | 24-bit signatures and first-fragment ticks are kept in every tag way; the costs of narrowing them are given in `doc/frag.rst` |
| The fragment payload travels on new signals of `cro_desc_if`, so the descriptor ports carry idle payload signals with slang lint suppressions in the interface | a separate payload interface is cleaner and not yet made |
| The background sweep probes every valid record older than the shortest nonzero timeout on each pass, so a flow idle for longer than that but within its own timeout is looked up, and fetched into the record cache when it is not cached, once per pass; stale DRAM copies of deleted flows are probed until their line is written back, and a DRAM copy last seen 2^24 or more ticks ago looks young | the DRAM copy of a cached record can be of another timeout class, because the record cache writes back only on eviction |
| Flows whose record sits in the 64-entry stash are not reached by the background sweep, and the sweep reads at most one bucket every 15 cycles at a 120-cycle DRAM latency | the sweep reads the DRAM buckets only, with eight reads in flight |
| No top-level test exhausts index nodes or segment arrays with pressure flushes running (R28 is checked in `unit/buf`), and in `test_age_eviction_race` every in-order packet won its race, so the losing order is not exercised | not yet written |
| A TCP packet whose routing header has segments left is keyed and matched against the policy table with the fixed header's destination, so its flow differs from the one the replies of the final destination create | only the pseudo-header takes the final destination |
| Near full load the table takes new flows only as fast as the stash empties, so `test_table_fill` paces its SYNs to the stash, and a burst of new flows larger than the free stash entries is refused | one chain is searched and carried out at a time and every step costs a DRAM round trip |
| About 60 kbit of lookup state stays in flip-flops: the data write queues of the record cache (33 kbit), the write-back buffer (6 kbit) and the keys of the stash and the miss entries (10 kbit each) | a write queue takes two writes a cycle, and neither a queue nor the write-back buffer is larger than the 4,096 bits up to which the RAM wrappers keep an array in flops; the stash and miss-entry keys are compared with every lookup in one cycle (`doc/fcache.rst`, Registers and RAMs) |
| cro_parse, cro_buf, cro_tcpst, cro_mem, cro_csr and the aging modules meet 2,604 ps before placement, each timed with the other units left out; cro_emit fails (see below), and cro_fcache, cro_flow, cro_seg and cro_frag have not been timed on this release | a whole-design run started on the previous release was stopped after about three hours while abc mapped cro_fcache, a run with cro_seg ran out of memory at 8.6 GB, and a run of cro_seg's control half alone was stopped when abc held 5.6 GB after 15 minutes; large RAMs whose address comes from logic rather than a register (cro_seg's build RAM and front lines, cro_flow's dispatch queue) are likely to fail as cro_parse's slot table did |
| cro_emit fails 2,604 ps before placement: worst slack -1,357.9 ps with 7,284 of 68,527 endpoints failing (-2,040.4 ps and 16,234 of 61,003 before its timing changes) (`make synth BLACKBOX="cro_parse cro_flow cro_fcache cro_tcpst cro_mem cro_csr cro_age cro_age_sweep cro_age_track cro_seg cro_buf cro_frag"`, `doc/synthesis.rst`) | most of them are on the claim path, which is still one cycle: the lane picks a source, the cache looks the direction up in its tags, and the grant drives the tag state, the data RAM read and the burst registers. A registered claim costs a cycle per burst, and back-to-back one-beat packets of different directions then need three cycles each instead of two, which 65-byte frames at line rate cannot afford unless the next packet is claimed a cycle earlier. The rest (-592 to -47 ps) follow the lane's beat decision into the entry references, the drain ring and the packet and notice counts; the drain ring and packet count were changed after the run and not synthesized again |
| The re-read answer of cro_parse now comes straight from the slot-table RAM output into cro_flow | that path has not been timed at the top level |
| The fakeram macros of ASAP7 have no defined read behaviour, and the RAM wrappers rely on a macro holding its read data through write and idle cycles | the simulation models in `dv/tb/macros` follow that rule; a real RAM library must be checked against it |
| Block ownership in cro_buf is checked by `make formal` to a depth of 13 cycles only, the stack spill and refill path is outside the proofs, and no answer-latency bound is proved; the cro_seg array-order proof is not written | the induction step of the ownership tasks was not decided in 10 minutes, 16 numbers cannot fill the rows a spill needs, and the array layout is private to cro_seg |
| cro_buf does not flag a free of a number that is not held, its four refusal counts have no statistics counter in the register map, and a 39-block reservation that finds the staging queue empty waits 43 cycles for its grant | pops carry no valid signal, so a granted pointer must be staged before the grant |
| Every context return and replay update is written through to DRAM | the context cache keeps no dirty lines, so evictions need no write-back |
| cro_mem needs a DRAM controller that returns the beats of one read burst together | per-client burst order depends on it; the checker asserts it |
| Mutants m006 and m008 are waived and m004 is proved equivalent with eqy; m016 survives its test and is not run in CI; m019 was removed because its line is gone | m016 changes outputs of `cro_flow_slots` that `cro_flow_table` ignores while nothing is found; its eqy proof inside the harness `dv/mutants/harness/cro_flow_slots_used.sv` (`make mutants-prove ID=m016 HARNESS=... DEPTH=20`) proves 4,392 of 4,393 pieces and leaves `lookup_issued` undecided, which is not a proof |
| Two lint waivers were added with the reason the existing ones give (a build reads whole file lists, so package items that only other units use are expected): Verilator `UNUSEDPARAM` on `cro_seg_pkg.sv` and slang `-Wno-unused-package-subroutine` | as stated |
| The proof configurations of `rtl/proof_builds.txt` are elaborated by `make elab` but not linted | they raise unused-bit and unused-parameter warnings, and a waiver for them has not been granted |
| No layout or coverage runs; timing after placement and the coverage targets are unmeasured | `make pnr` and `make coverage` are not set up |
| `.ci/run` took 1,221 s (about 20 minutes) on 8 cores, above the ten-minute aim (`make test` about 11 minutes, `make mutants` about 8) | the top-level cases, the fragment and aging benches, the out-of-order unit benches and the mutants dominate |
