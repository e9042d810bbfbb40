const
  -- when a drain push or extend is published: 0 at the operation, 1 once the operation's own
  -- plan has issued, 2 once every earlier plan of the direction has issued, 3 a push as 2 and
  -- an extend as 1
  PUBLISH : 2;
  -- false lets a compare or overwrite pass an earlier plan that writes the same bytes
  FIX_RULE4 : true;
  -- false lets a plan write index-node words while an earlier plan writing that node is out
  FIX_NODE_ORDER : true;
  -- false lets an overlap walk read an index node that an earlier plan has not yet written
  FIX_WALK : true;
  -- false starts a drain on the cut-through count alone
  FIX_SIDE : true;
  -- false matches a drain-done report through the flow that now holds the tuple
  FIX_GEN : true;
  -- false frees a deleted flow's array at once instead of keeping it dying
  FIX_DYING : true;
  -- false lets in-order bytes grow the entry that ends at the in-order point past its field
  -- range while its drain waits or is queued
  FIX_CLOSE : true;
  -- false holds a FIN below held bytes or below a held FIN
  FIX_FIN_WINDOW : true;
  -- false ends a stream without a drain only at the FIN of the packet in hand
  FIX_FIN_END : true;
  -- false lets a deletion or RST end the stream of an empty array whose stream never began
  FIX_OPEN : true;
  LAST_WINS : true;

  -- admission of requests into the array pipe (R22), checked on its own with DATA false
  ADMIT : false;
  DATA : true;
  -- false admits no request while the dying table is full
  FIX_DYING_ROOM : true;
  -- false admits no request, links included, while the spill queue is full
  FIX_SPILL_ROOM : true;
  ADMIT_FLOWS : 2;
  DYING_ENTRIES : 1;
  SPILL_DEPTH : 1;
  LIST_DEPTH : 1;

  FIN : false;
  UNITS : 4;
  -- bytes an entry's length field can hold
  RANGE : 2;
  BLOCK_UNITS : 2;
  BLOCKS : 6;
  LEAF_ENTRIES : 2;
  LEAVES : 6;
  SEGMENTS : 2;
  SEG_SLOTS : SEGMENTS + 1;
  ENTRIES : SEGMENTS + 1;
  ARRAYS : 2;
  PLANS : 3;
  NODE_WRITES : 5;
  MAX_LEN : 2;
  PACKETS_OLD : 3;
  PACKETS_NEW : 1;
  CUTS : PACKETS_OLD + PACKETS_NEW;
  CUT_DEPTH : 3;
  SIDE_DEPTH : 2;
  READY_DEPTH : 2;
  PUB_DEPTH : 3;
  EXTEND_DEPTH : 4;
  END_DEPTH : 2;

type
  gen_t : 0..1;
  unit_t : 0..UNITS-1;
  pos_t : 0..UNITS;
  block_t : 0..BLOCKS-1;
  cell_t : 0..BLOCK_UNITS-1;
  fill_t : 0..BLOCK_UNITS;
  leaf_t : 0..LEAVES-1;
  leaf_ref_t : 0..LEAVES;
  count_t : 0..LEAF_ENTRIES;
  entry_t : 0..LEAF_ENTRIES-1;
  word_t : 0..LEAF_ENTRIES;
  value_t : 0..2*UNITS;
  array_t : 0..ARRAYS-1;
  array_ref_t : 0..ARRAYS;
  plan_t : 0..PLANS-1;
  plan_ref_t : 0..PLANS;
  cut_t : 0..CUTS;

  owner_e : enum { FREE, SEG, DRAIN };
  admit_flow_t : 0..ADMIT_FLOWS-1;
  -- a flow's drain: none, waiting in the spill queue, threaded in the ready list, in the slot,
  -- or reported done with its drain-done request not yet admitted
  admit_drain_e : enum { AD_NONE, AD_SPILL, AD_LIST, AD_SLOT, AD_DONE };
  -- a flow: live, deletion requested, deletion waiting for the dying table, dying, gone
  admit_flow_e : enum { AF_LIVE, AF_DELETE, AF_WAIT, AF_DYING, AF_GONE };
  kind_e : enum { K_NEW, K_CMP, K_OVR };
  drain_e : enum { D_NONE, D_PENDING, D_QUEUED, D_RUNNING };
  slot_e : enum { S_IDLE, S_WAIT, S_RUN, S_DONE, S_END };

  entry_word_t : record
    block : block_t;
    first : cell_t;
    bytes : 1..BLOCK_UNITS;
  end;

  leaf_node_t : record
    count : count_t;
    next : leaf_ref_t;
    entry : array[entry_t] of entry_word_t;
  end;

  location_t : record
    block : block_t;
    cell : cell_t;
    leaf : leaf_t;
  end;

  segment_t : record
    start : pos_t;
    stop : pos_t;
    head : leaf_t;
    tail : leaf_t;
  end;

  piece_t : record
    unit : unit_t;
    block : block_t;
    cell : cell_t;
    kind : kind_e;
    value : value_t;
    buffered : value_t;
  end;

  node_write_t : record
    leaf : leaf_t;
    word : word_t;
    count : count_t;
    next : leaf_ref_t;
    entry : entry_word_t;
  end;

  plan_entry_t : record
    valid : boolean;
    gen : gen_t;
    port : 0..1;
    rank : plan_t;
    pieces : 0..MAX_LEN;
    piece : array[0..MAX_LEN-1] of piece_t;
    writes : 0..NODE_WRITES;
    write : array[0..NODE_WRITES-1] of node_write_t;
  end;

  drain_desc_t : record
    gen : gen_t;
    owner : array_t;
    start : pos_t;
    stop : pos_t;
    head : leaf_t;
    cut : cut_t;
    gap : boolean;
    eos : boolean;
  end;

  publish_t : record
    push : boolean;
    desc : drain_desc_t;
    stop : pos_t;
    eos : boolean;
    wait : array[plan_t] of boolean;
  end;

  array_entry_t : record
    used : boolean;
    gen : gen_t;
    dying : boolean;
    segments : 0..SEG_SLOTS;
    seg : array[0..SEG_SLOTS-1] of segment_t;
    drain : drain_e;
    start : pos_t;
    stop : pos_t;
    eos : boolean;
    aborting : boolean;
    tail : leaf_t;
    pubs : 0..PUB_DEPTH;
    pub : array[0..PUB_DEPTH-1] of publish_t;
  end;

  cut_entry_t : record
    gen : gen_t;
    start : pos_t;
    stop : pos_t;
    variant : 0..1;
    eos : boolean;
  end;

  end_entry_t : record
    gen : gen_t;
    cut : cut_t;
  end;

  slot_state_t : record
    state : slot_e;
    desc : drain_desc_t;
    stop : pos_t;
    pos : pos_t;
    gap : boolean;
    eos : boolean;
    leaf : leaf_t;
    snap : leaf_node_t;
    index : count_t;
    offset : fill_t;
  end;

  report_t : record
    gen : gen_t;
    owner : array_t;
    stop : pos_t;
    eos : boolean;
  end;

var
  -- dram
  cell : array[block_t] of array[cell_t] of value_t;
  node : array[leaf_t] of leaf_node_t;

  -- ownership
  block_owner : array[block_t] of owner_e;
  block_gen : array[block_t] of gen_t;
  leaf_owner : array[leaf_t] of owner_e;
  leaf_gen : array[leaf_t] of gen_t;

  -- cro_seg
  shadow : array[leaf_t] of leaf_node_t;
  arr : array[array_t] of array_entry_t;
  array_of : array[gen_t] of array_ref_t;
  next_seq : array[gen_t] of pos_t;
  -- delivered, cut through or queued for a drain
  queued : array[gen_t] of pos_t;
  fin_valid : array[gen_t] of boolean;
  fin_at : array[gen_t] of pos_t;
  end_made : array[gen_t] of boolean;
  -- a cut-through packet or a drain has been made (ctx_valid of the record)
  began : array[gen_t] of boolean;
  plan : array[plan_t] of plan_entry_t;
  cuts : cut_t;

  -- ready list, drain slot and messages
  ready_count : 0..READY_DEPTH;
  ready : array[0..READY_DEPTH-1] of drain_desc_t;
  slot : slot_state_t;
  extends : 0..EXTEND_DEPTH;
  extend : array[0..EXTEND_DEPTH-1] of report_t;
  finish_valid : boolean;
  finish : report_t;
  done_valid : boolean;
  done : report_t;
  end_count : 0..END_DEPTH;
  end_queue : array[0..END_DEPTH-1] of end_entry_t;

  -- lane
  cut_count : 0..CUT_DEPTH;
  cut_queue : array[0..CUT_DEPTH-1] of cut_entry_t;
  side_count : array[gen_t] of 0..SIDE_DEPTH;
  side_queue : array[gen_t] of array[0..SIDE_DEPTH-1] of cut_entry_t;
  taken : cut_t;

  -- flows and scanner
  live : array[gen_t] of boolean;
  reset : array[gen_t] of boolean;
  -- a packet with payload has arrived, so the direction has a lane
  lane_bound : array[gen_t] of boolean;
  sent : array[gen_t] of 0..PACKETS_OLD;
  current : gen_t;
  expect : array[gen_t] of array[unit_t] of value_t;
  location : array[gen_t] of array[unit_t] of location_t;
  delivered : array[gen_t] of pos_t;
  ended : array[gen_t] of boolean;

  -- plan under construction
  fresh : plan_entry_t;

  -- admission
  admit_flow : array[admit_flow_t] of admit_flow_e;
  admit_drain : array[admit_flow_t] of admit_drain_e;
  admit_pushed : array[admit_flow_t] of boolean;
  dying_used : 0..DYING_ENTRIES;
  spill_used : 0..SPILL_DEPTH;
  list_used : 0..LIST_DEPTH;
  slot_used : boolean;

function packet_limit(g : gen_t) : 0..PACKETS_OLD;
begin
  if g = 0 then return PACKETS_OLD; endif;
  return PACKETS_NEW;
end;

function byte_value(u : unit_t; variant : 0..1) : value_t;
begin
  return u * 2 + variant + 1;
end;

function buffered_in(a : array_t; u : unit_t) : boolean;
begin
  for i : 0..SEG_SLOTS-1 do
    if i < arr[a].segments then
      if arr[a].seg[i].start <= u & u < arr[a].seg[i].stop then return true; endif;
    endif;
  endfor;
  return false;
end;

function segment_ending(a : array_t; p : pos_t) : 0..SEG_SLOTS;
begin
  for i : 0..SEG_SLOTS-1 do
    if i < arr[a].segments then
      if arr[a].seg[i].stop = p then return i; endif;
    endif;
  endfor;
  return SEG_SLOTS;
end;

function segment_starting(a : array_t; p : pos_t) : 0..SEG_SLOTS;
begin
  for i : 0..SEG_SLOTS-1 do
    if i < arr[a].segments then
      if arr[a].seg[i].start = p then return i; endif;
    endif;
  endfor;
  return SEG_SLOTS;
end;

function entries_used(a : array_t) : 0..SEG_SLOTS+1;
begin
  if arr[a].drain = D_NONE then return arr[a].segments; endif;
  return arr[a].segments + 1;
end;

function holes(a : array_t; n : pos_t) : 0..SEG_SLOTS;
var h : 0..SEG_SLOTS;
begin
  h := 0;
  for i : 0..SEG_SLOTS-1 do
    if i < arr[a].segments then
      if arr[a].seg[i].start > n then h := h + 1; endif;
    endif;
  endfor;
  return h;
end;

-- the in-order point has reached or passed the FIN, so the direction is closed
function closed(g : gen_t) : boolean;
begin
  return fin_valid[g] & next_seq[g] >= fin_at[g];
end;

-- an empty array stays while it holds the FIN of a stream that has not ended
function keeps_fin(a : array_t) : boolean;
begin
  return fin_valid[arr[a].gen] & !end_made[arr[a].gen] & !arr[a].aborting;
end;

-- refused packets change nothing, so they are not generated
function out_of_window(g : gen_t; e : pos_t; fin : boolean) : boolean;
var a : array_ref_t;
begin
  if fin_valid[g] then
    if e > fin_at[g] then return true; endif;
    if fin & FIX_FIN_WINDOW & e < fin_at[g] then return true; endif;
  endif;
  a := array_of[g];
  if fin & FIX_FIN_WINDOW & a != ARRAYS then
    for i : 0..SEG_SLOTS-1 do
      if i < arr[a].segments then
        if arr[a].seg[i].stop > e then return true; endif;
      endif;
    endfor;
  endif;
  return false;
end;

function plan_writes_leaf(q : plan_t; n : leaf_t) : boolean;
begin
  for k : 0..NODE_WRITES-1 do
    if k < plan[q].writes then
      if plan[q].write[k].leaf = n then return true; endif;
    endif;
  endfor;
  return false;
end;

function plan_writes_cell(q : plan_t; b : block_t; c : cell_t) : boolean;
begin
  for k : 0..MAX_LEN-1 do
    if k < plan[q].pieces then
      if plan[q].piece[k].block = b & plan[q].piece[k].cell = c
         & plan[q].piece[k].kind != K_CMP then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

-- an overlap walk reads the leaf of each overlapped byte
function walk_ready(g : gen_t; a : array_ref_t; x : unit_t; y : pos_t) : boolean;
begin
  if !FIX_WALK | a = ARRAYS then return true; endif;
  for u : unit_t do
    if x <= u & u < y then
      if buffered_in(a, u) then
        for q : plan_t do
          if plan[q].valid then
            if plan_writes_leaf(q, location[g][u].leaf) then return false; endif;
          endif;
        endfor;
      endif;
    endif;
  endfor;
  return true;
end;

function leaf_current(n : leaf_t) : boolean;
begin
  if node[n].count != shadow[n].count | node[n].next != shadow[n].next then return false; endif;
  for k : entry_t do
    if k < shadow[n].count then
      if node[n].entry[k].block != shadow[n].entry[k].block
         | node[n].entry[k].first != shadow[n].entry[k].first
         | node[n].entry[k].bytes != shadow[n].entry[k].bytes then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

-- a retransmission with other content only matters over buffered bytes
function overlaps(g : gen_t; x : unit_t; y : pos_t) : boolean;
var a : array_ref_t;
begin
  a := array_of[g];
  if a = ARRAYS then return false; endif;
  for u : unit_t do
    if x <= u & u < y then
      if buffered_in(a, u) then return true; endif;
    endif;
  endfor;
  return false;
end;

function free_plan() : plan_ref_t;
begin
  for q : plan_t do
    if !plan[q].valid then return q; endif;
  endfor;
  return PLANS;
end;

function plans_valid() : 0..PLANS;
var n : 0..PLANS;
begin
  n := 0;
  for q : plan_t do
    if plan[q].valid then n := n + 1; endif;
  endfor;
  return n;
end;

-- oldest plan of its port, and nothing earlier it must wait for
function may_issue(q : plan_t) : boolean;
begin
  if !plan[q].valid then return false; endif;
  for r : plan_t do
    if plan[r].valid & plan[r].rank < plan[q].rank then
      if plan[r].port = plan[q].port then return false; endif;
      if FIX_RULE4 then
        for k : 0..MAX_LEN-1 do
          if k < plan[q].pieces then
            if plan[q].piece[k].kind != K_NEW
               & plan_writes_cell(r, plan[q].piece[k].block, plan[q].piece[k].cell) then
              return false;
            endif;
          endif;
        endfor;
      endif;
      if FIX_NODE_ORDER then
        for k : 0..NODE_WRITES-1 do
          if k < plan[q].writes then
            if plan_writes_leaf(r, plan[q].write[k].leaf) then return false; endif;
          endif;
        endfor;
      endif;
    endif;
  endfor;
  return true;
end;

procedure clear_plan(var p : plan_entry_t);
begin
  undefine p;
  p.valid := false;
end;

procedure clear_array(a : array_t);
begin
  undefine arr[a];
  arr[a].used := false;
end;

procedure clear_slot();
begin
  undefine slot;
  slot.state := S_IDLE;
end;

function alloc_block(g : gen_t; o : owner_e) : block_t;
begin
  for b : block_t do
    if block_owner[b] = FREE then
      block_owner[b] := o;
      block_gen[b] := g;
      return b;
    endif;
  endfor;
  error "block pool runs out";
end;

function alloc_leaf(g : gen_t; o : owner_e) : leaf_t;
begin
  for n : leaf_t do
    if leaf_owner[n] = FREE then
      leaf_owner[n] := o;
      leaf_gen[n] := g;
      undefine shadow[n];
      shadow[n].count := 0;
      shadow[n].next := LEAVES;
      return n;
    endif;
  endfor;
  error "index nodes run out";
end;

procedure free_block(b : block_t; g : gen_t);
begin
  assert block_owner[b] = DRAIN & block_gen[b] = g "a drain frees only blocks it owns";
  block_owner[b] := FREE;
  undefine block_gen[b];
  for c : cell_t do cell[b][c] := 0; endfor;
end;

procedure free_leaf(n : leaf_t; g : gen_t);
begin
  assert leaf_owner[n] = DRAIN & leaf_gen[n] = g "a drain frees only index nodes it owns";
  leaf_owner[n] := FREE;
  undefine leaf_gen[n];
  undefine node[n];
  node[n].count := 0;
  node[n].next := LEAVES;
  undefine shadow[n];
end;

-- copy a word of the shadow leaf into the plan, replacing an earlier write of the same word
procedure write_word(n : leaf_t; w : word_t);
var k : 0..NODE_WRITES;
begin
  k := fresh.writes;
  for i : 0..NODE_WRITES-1 do
    if i < fresh.writes then
      if fresh.write[i].leaf = n & fresh.write[i].word = w then k := i; endif;
    endif;
  endfor;
  assert k < NODE_WRITES "plan node writes overflow";
  undefine fresh.write[k];
  fresh.write[k].leaf := n;
  fresh.write[k].word := w;
  if w = 0 then
    fresh.write[k].count := shadow[n].count;
    fresh.write[k].next := shadow[n].next;
  else
    fresh.write[k].entry := shadow[n].entry[w-1];
  endif;
  if k = fresh.writes then fresh.writes := fresh.writes + 1; endif;
end;

procedure add_piece(u : unit_t; b : block_t; c : cell_t; k : kind_e; v : value_t; old : value_t);
begin
  assert fresh.pieces < MAX_LEN "plan pieces overflow";
  fresh.piece[fresh.pieces].unit := u;
  fresh.piece[fresh.pieces].block := b;
  fresh.piece[fresh.pieces].cell := c;
  fresh.piece[fresh.pieces].kind := k;
  fresh.piece[fresh.pieces].value := v;
  if k = K_NEW then
    undefine fresh.piece[fresh.pieces].buffered;
  else
    fresh.piece[fresh.pieces].buffered := old;
  endif;
  fresh.pieces := fresh.pieces + 1;
end;

-- place one byte after the last entry of the chain whose tail leaf is t
procedure append_byte(g : gen_t; u : unit_t; v : value_t; var t : leaf_t; o : owner_e);
var c : count_t;
    b : block_t;
    k : cell_t;
    n : leaf_t;
begin
  c := shadow[t].count;
  if c > 0 & shadow[t].entry[c-1].first + shadow[t].entry[c-1].bytes < BLOCK_UNITS then
    b := shadow[t].entry[c-1].block;
    k := shadow[t].entry[c-1].first + shadow[t].entry[c-1].bytes;
    shadow[t].entry[c-1].bytes := shadow[t].entry[c-1].bytes + 1;
    write_word(t, c);
  else
    b := alloc_block(g, o);
    k := 0;
    if c < LEAF_ENTRIES then
      shadow[t].entry[c].block := b;
      shadow[t].entry[c].first := 0;
      shadow[t].entry[c].bytes := 1;
      shadow[t].count := c + 1;
      write_word(t, c + 1);
      write_word(t, 0);
    else
      n := alloc_leaf(g, o);
      shadow[n].entry[0].block := b;
      shadow[n].entry[0].first := 0;
      shadow[n].entry[0].bytes := 1;
      shadow[n].count := 1;
      write_word(n, 1);
      write_word(n, 0);
      shadow[t].next := n;
      write_word(t, 0);
      t := n;
    endif;
  endif;
  add_piece(u, b, k, K_NEW, v, 0);
  location[g][u].block := b;
  location[g][u].cell := k;
  location[g][u].leaf := t;
  expect[g][u] := v;
end;

-- bytes placed before a segment end at a block boundary, in a leaf of their own
procedure prepend_run(g : gen_t; x : unit_t; y : pos_t; variant : 0..1; a : array_t; i : 0..SEG_SLOTS-1);
var b : block_t;
    n : leaf_t;
    first : cell_t;
begin
  assert y - x <= BLOCK_UNITS "prepend fits one block";
  b := alloc_block(g, SEG);
  n := alloc_leaf(g, SEG);
  first := BLOCK_UNITS - (y - x);
  shadow[n].count := 1;
  shadow[n].next := arr[a].seg[i].head;
  shadow[n].entry[0].block := b;
  shadow[n].entry[0].first := first;
  shadow[n].entry[0].bytes := y - x;
  write_word(n, 1);
  write_word(n, 0);
  for u : unit_t do
    if x <= u & u < y then
      add_piece(u, b, first + u - x, K_NEW, byte_value(u, variant), 0);
      location[g][u].block := b;
      location[g][u].cell := first + u - x;
      location[g][u].leaf := n;
      expect[g][u] := byte_value(u, variant);
    endif;
  endfor;
  arr[a].seg[i].head := n;
  arr[a].seg[i].start := x;
end;

-- hand every block and leaf of a chain from its segment to its drain
procedure give_to_drain(g : gen_t; head : leaf_t; tail : leaf_t);
var n : leaf_ref_t;
begin
  n := head;
  for step : leaf_t do
    if n != LEAVES then
      assert leaf_owner[n] = SEG & leaf_gen[n] = g "a segment owns its chain";
      leaf_owner[n] := DRAIN;
      for k : entry_t do
        if k < shadow[n].count then
          assert block_owner[shadow[n].entry[k].block] = SEG
                 & block_gen[shadow[n].entry[k].block] = g "a segment owns its blocks";
          block_owner[shadow[n].entry[k].block] := DRAIN;
        endif;
      endfor;
      if n = tail then
        n := LEAVES;
      else
        n := shadow[n].next;
        assert n != LEAVES "chain reaches its tail";
      endif;
    endif;
  endfor;
end;

procedure remove_segment(a : array_t; i : 0..SEG_SLOTS-1);
begin
  for j : 0..SEG_SLOTS-2 do
    if j >= i & j + 1 < arr[a].segments then arr[a].seg[j] := arr[a].seg[j+1]; endif;
  endfor;
  arr[a].segments := arr[a].segments - 1;
  undefine arr[a].seg[arr[a].segments];
end;

procedure add_publish(a : array_t; q : plan_ref_t; push : boolean);
var p : 0..PUB_DEPTH;
begin
  p := arr[a].pubs;
  assert p < PUB_DEPTH "publish queue overflow";
  arr[a].pub[p].push := push;
  undefine arr[a].pub[p].desc;
  arr[a].pub[p].stop := arr[a].stop;
  arr[a].pub[p].eos := arr[a].eos;
  for r : plan_t do
    if PUBLISH = 0 then
      arr[a].pub[p].wait[r] := false;
    elsif PUBLISH = 1 | (PUBLISH = 3 & !push) then
      arr[a].pub[p].wait[r] := r = q;
    else
      arr[a].pub[p].wait[r] := plan[r].valid & plan[r].gen = arr[a].gen;
    endif;
  endfor;
  arr[a].pubs := p + 1;
end;

procedure release_array(a : array_t);
var g : gen_t;
begin
  g := arr[a].gen;
  if array_of[g] = a then array_of[g] := ARRAYS; endif;
  clear_array(a);
end;

-- the head segment (or the segment a flush reaches) becomes the direction's drain
procedure make_drain(a : array_t; q : plan_ref_t; gap : boolean);
var g : gen_t;
    p : 0..PUB_DEPTH;
begin
  g := arr[a].gen;
  assert arr[a].drain = D_NONE & arr[a].segments > 0 "one drain per direction";
  give_to_drain(g, arr[a].seg[0].head, arr[a].seg[0].tail);
  arr[a].drain := D_PENDING;
  arr[a].start := arr[a].seg[0].start;
  arr[a].stop := arr[a].seg[0].stop;
  -- the last segment of an aborting array ends the stream, with abort unless it reaches the FIN
  arr[a].eos := !end_made[g]
                & ((fin_valid[g] & fin_at[g] = arr[a].stop)
                   | (FIN & arr[a].aborting & arr[a].segments = 1));
  began[g] := true;
  if arr[a].eos then end_made[g] := true; endif;
  arr[a].tail := arr[a].seg[0].tail;
  if next_seq[g] < arr[a].stop then next_seq[g] := arr[a].stop; endif;
  add_publish(a, q, true);
  p := arr[a].pubs - 1;
  arr[a].pub[p].desc.gen := g;
  arr[a].pub[p].desc.owner := a;
  arr[a].pub[p].desc.start := arr[a].seg[0].start;
  arr[a].pub[p].desc.stop := arr[a].seg[0].stop;
  arr[a].pub[p].desc.head := arr[a].seg[0].head;
  arr[a].pub[p].desc.cut := cuts;
  arr[a].pub[p].desc.gap := gap | arr[a].start > queued[g];
  arr[a].pub[p].desc.eos := arr[a].eos;
  if queued[g] < arr[a].stop then queued[g] := arr[a].stop; endif;
  remove_segment(a, 0);
end;

-- the drain ends the stream at its stop; a pending publication still carries the flag
procedure drain_ends_stream(a : array_t);
var p : 0..PUB_DEPTH;
begin
  arr[a].eos := true;
  end_made[arr[a].gen] := true;
  if arr[a].pubs > 0 then
    p := arr[a].pubs - 1;
    arr[a].pub[p].eos := true;
    if arr[a].pub[p].push then arr[a].pub[p].desc.eos := true; endif;
  else
    add_publish(a, PLANS, false);
  endif;
end;

-- a stream end without a drain, sent once the lane has taken the cut-through packets before it
procedure end_without_drain(g : gen_t);
begin
  assert end_count < END_DEPTH "stream-end queue overflow";
  end_queue[end_count].gen := g;
  end_queue[end_count].cut := cuts;
  end_count := end_count + 1;
  end_made[g] := true;
end;

-- once n is at a held FIN, the stream ends exactly there
procedure settle_fin(g : gen_t; own : boolean);
var a : array_ref_t;
begin
  if fin_valid[g] & !end_made[g] & next_seq[g] = fin_at[g] then
    a := array_of[g];
    if a != ARRAYS & (arr[a].segments > 0 | arr[a].drain != D_NONE) then
      -- closed segments queued behind the drain take the flag when their own drain is made
      if arr[a].segments = 0 & arr[a].stop = fin_at[g] then drain_ends_stream(a); endif;
    elsif FIX_FIN_END | own then
      end_without_drain(g);
      if a != ARRAYS & arr[a].pubs = 0 then release_array(a); endif;
    endif;
  endif;
end;

function new_array(g : gen_t) : array_t;
begin
  for a : array_t do
    if !arr[a].used then
      undefine arr[a];
      arr[a].used := true;
      arr[a].gen := g;
      arr[a].dying := false;
      arr[a].aborting := false;
      arr[a].segments := 0;
      arr[a].drain := D_NONE;
      arr[a].pubs := 0;
      array_of[g] := a;
      return a;
    endif;
  endfor;
  error "segment arrays run out";
end;

procedure cut_through(g : gen_t; x : pos_t; y : pos_t; variant : 0..1; fin : boolean);
begin
  assert cut_count < CUT_DEPTH "cut-through queue overflow";
  cut_queue[cut_count].gen := g;
  cut_queue[cut_count].start := x;
  cut_queue[cut_count].stop := y;
  cut_queue[cut_count].variant := variant;
  cut_queue[cut_count].eos := fin;
  cut_count := cut_count + 1;
  cuts := cuts + 1;
  for u : unit_t do
    if x <= u & u < y then expect[g][u] := byte_value(u, variant); endif;
  endfor;
  next_seq[g] := y;
  queued[g] := y;
  if x < y then began[g] := true; endif;
  if fin then
    fin_valid[g] := true;
    fin_at[g] := y;
    end_made[g] := true;
  endif;
end;

-- one data packet of the current flow, trimmed to the in-order point
procedure packet(g : gen_t; s : unit_t; e : pos_t; variant : 0..1; port : 0..1; fin : boolean);
var a : array_ref_t;
    x : unit_t;
    p : pos_t;
    y : pos_t;
    reach : pos_t;
    run : boolean;
    left : 0..SEG_SLOTS;
    right : 0..SEG_SLOTS;
    last : 0..SEG_SLOTS;
    in_order : boolean;
    to_drain : boolean;
    close : boolean;
    q : plan_ref_t;
    t : leaf_t;
    v : value_t;
begin
  a := array_of[g];
  x := s;
  if x < next_seq[g] then x := next_seq[g]; endif;
  in_order := x = next_seq[g];

  -- cut through when nothing of the direction is queued or owed and no buffered byte is overlapped
  if in_order & port = 0 & queued[g] = next_seq[g] then
    if a = ARRAYS then
      cut_through(g, x, e, variant, fin);
      return;
    endif;
    if arr[a].drain = D_NONE
       & (arr[a].segments = 0 | e <= arr[a].seg[0].start) then
      cut_through(g, x, e, variant, fin);
      if arr[a].segments > 0 then
        if arr[a].seg[0].start = e then make_drain(a, PLANS, false); endif;
      elsif !keeps_fin(a) then
        release_array(a);
      endif;
      return;
    endif;
  endif;

  if a = ARRAYS then a := new_array(g); endif;

  -- the run of new bytes, at most one for packets of two bytes
  run := false;
  for u : unit_t do
    if x <= u & u < e & !buffered_in(a, u) then
      if !run then p := u; run := true; endif;
      y := u + 1;
    endif;
  endfor;

  -- in-order bytes extend the entry that ends at n, a closed segment queued behind the drain
  -- or else the drain itself
  last := SEG_SLOTS;
  if in_order & arr[a].drain != D_NONE then last := segment_ending(a, x); endif;
  close := false;
  left := SEG_SLOTS;
  right := SEG_SLOTS;
  if run then
    right := segment_starting(a, y);
    if in_order & arr[a].drain != D_NONE then
      reach := y;
      if right != SEG_SLOTS then reach := arr[a].seg[right].stop; endif;
      if last != SEG_SLOTS then
        close := FIX_CLOSE & reach - arr[a].seg[last].start > RANGE;
      elsif arr[a].stop != next_seq[g] then
        -- in-order bytes were skipped, so no entry ends at n
        close := true;
      else
        -- the head of a running drain is rebased instead
        close := FIX_CLOSE & arr[a].drain != D_RUNNING & reach - arr[a].start > RANGE;
      endif;
    endif;
  endif;
  to_drain := in_order & arr[a].drain != D_NONE & last = SEG_SLOTS & !close;
  if run & !to_drain & !close then left := segment_ending(a, p); endif;

  if run then
    -- a ninth hole: nothing of the packet is stored
    if !in_order & left = SEG_SLOTS & right = SEG_SLOTS
       & (holes(a, next_seq[g]) = SEGMENTS | entries_used(a) = ENTRIES) then
      if arr[a].segments = 0 & arr[a].drain = D_NONE & !keeps_fin(a) then release_array(a); endif;
      return;
    endif;

    -- no entry left behind a closed one: the in-order bytes are skipped with a gap marker
    if close & right = SEG_SLOTS & entries_used(a) = ENTRIES then
      next_seq[g] := e;
      if fin then
        fin_valid[g] := true;
        fin_at[g] := e;
      endif;
      return;
    endif;
  endif;

  q := free_plan();
  undefine fresh;
  fresh.valid := true;
  fresh.gen := g;
  fresh.port := port;
  fresh.rank := plans_valid();
  fresh.pieces := 0;
  fresh.writes := 0;

  -- compare or overwrite the overlapped bytes
  for u : unit_t do
    if x <= u & u < e & buffered_in(a, u) then
      if !FIX_WALK then
        assert leaf_current(location[g][u].leaf) "an overlap walk reads the current index node";
      endif;
      v := expect[g][u];
      if LAST_WINS then
        add_piece(u, location[g][u].block, location[g][u].cell, K_OVR, byte_value(u, variant), v);
        expect[g][u] := byte_value(u, variant);
      else
        add_piece(u, location[g][u].block, location[g][u].cell, K_CMP, byte_value(u, variant), v);
      endif;
    endif;
  endfor;

  -- place the new bytes
  if run then
    if to_drain then
      t := arr[a].tail;
      for u : unit_t do
        if p <= u & u < y then append_byte(g, u, byte_value(u, variant), t, DRAIN); endif;
      endfor;
      arr[a].tail := t;
      arr[a].stop := y;
      if right != SEG_SLOTS then
        -- merge with the segment the run reaches while the drain is queued or running
        shadow[t].next := arr[a].seg[right].head;
        write_word(t, 0);
        give_to_drain(g, arr[a].seg[right].head, arr[a].seg[right].tail);
        arr[a].tail := arr[a].seg[right].tail;
        arr[a].stop := arr[a].seg[right].stop;
        remove_segment(a, right);
      endif;
      assert arr[a].drain = D_RUNNING | arr[a].stop - arr[a].start <= RANGE
             "an entry that ends at the in-order point stays within its field range";
      next_seq[g] := arr[a].stop;
      queued[g] := arr[a].stop;
    elsif left != SEG_SLOTS then
      t := arr[a].seg[left].tail;
      for u : unit_t do
        if p <= u & u < y then append_byte(g, u, byte_value(u, variant), t, SEG); endif;
      endfor;
      arr[a].seg[left].tail := t;
      arr[a].seg[left].stop := y;
      if right != SEG_SLOTS then
        shadow[t].next := arr[a].seg[right].head;
        write_word(t, 0);
        arr[a].seg[left].tail := arr[a].seg[right].tail;
        arr[a].seg[left].stop := arr[a].seg[right].stop;
        remove_segment(a, right);
      endif;
      if in_order then
        assert arr[a].seg[left].stop - arr[a].seg[left].start <= RANGE
               "an entry that ends at the in-order point stays within its field range";
        next_seq[g] := arr[a].seg[left].stop;
      endif;
    elsif right != SEG_SLOTS then
      prepend_run(g, p, y, variant, a, right);
      if close then next_seq[g] := arr[a].seg[right].stop; endif;
    else
      -- a new segment, inserted in order
      assert arr[a].segments < SEG_SLOTS "segment array overflow";
      right := arr[a].segments;
      for j : 0..SEG_SLOTS-1 do
        if j < arr[a].segments then
          if arr[a].seg[j].start > p & right = arr[a].segments then right := j; endif;
        endif;
      endfor;
      for j := SEG_SLOTS-1 to 1 by -1 do
        if j > right & j <= arr[a].segments then arr[a].seg[j] := arr[a].seg[j-1]; endif;
      endfor;
      arr[a].segments := arr[a].segments + 1;
      t := alloc_leaf(g, SEG);
      arr[a].seg[right].head := t;
      for u : unit_t do
        if p <= u & u < y then append_byte(g, u, byte_value(u, variant), t, SEG); endif;
      endfor;
      arr[a].seg[right].tail := t;
      arr[a].seg[right].start := p;
      arr[a].seg[right].stop := y;
      if close then next_seq[g] := y; endif;
    endif;
  elsif to_drain then
    next_seq[g] := arr[a].stop;
  endif;

  plan[q] := fresh;
  undefine fresh;
  if fin then
    fin_valid[g] := true;
    fin_at[g] := e;
  endif;

  -- publish what the drain may now read
  if to_drain then
    add_publish(a, q, false);
  elsif in_order & arr[a].drain = D_NONE then
    assert arr[a].segments > 0 & arr[a].seg[0].start = next_seq[g] "in-order bytes reach the head";
    make_drain(a, q, false);
  endif;
end;

-- a FIN without payload at f
procedure fin_only(g : gen_t; f : pos_t; port : 0..1);
var a : array_ref_t;
    idle : boolean;
begin
  a := array_of[g];
  idle := a = ARRAYS;
  if !idle then idle := arr[a].segments = 0 & arr[a].drain = D_NONE; endif;
  if f = next_seq[g] & port = 0 & queued[g] = f & idle then
    cut_through(g, f, f, 0, true);
  else
    -- a FIN held out of order is kept in a segment array, a new one if need be
    if f > next_seq[g] & a = ARRAYS then a := new_array(g); endif;
    fin_valid[g] := true;
    fin_at[g] := f;
  endif;
end;

procedure deliver(g : gen_t; u : unit_t; x : value_t; gap : boolean);
begin
  assert !ended[g] "nothing of a direction follows its stream end";
  assert u = delivered[g] | (gap & u > delivered[g]) "bytes are delivered in order, each once";
  for k : unit_t do
    if delivered[g] <= k & k < u then
      assert expect[g][k] = 0 "a gap covers only bytes that were never stored";
    endif;
  endfor;
  assert x != 0 & x = expect[g][u] "every delivered byte is the winning stream byte";
  delivered[g] := u + 1;
end;

procedure end_stream(g : gen_t);
begin
  assert !ended[g] "a stream ends once";
  assert fin_valid[g] | !live[g] | reset[g] "a stream ends at a FIN, a deletion or a RST";
  for u : unit_t do
    assert expect[g][u] = 0 | u < delivered[g] "every accepted byte is delivered before the stream end";
  endfor;
  ended[g] := true;
end;

procedure flush_or_release(a : array_t);
begin
  if arr[a].aborting & arr[a].segments > 0 then
    make_drain(a, PLANS, true);
  elsif arr[a].segments > 0 & arr[a].seg[0].start <= next_seq[arr[a].gen] then
    make_drain(a, PLANS, false);
  elsif arr[a].segments = 0 & arr[a].pubs = 0 & !keeps_fin(a) then
    release_array(a);
  endif;
end;

-- a deletion or valid RST over one direction, with the open flag of the record before it
procedure abort_pass(g : gen_t; deleting : boolean);
var a : array_ref_t;
    stream_open : boolean;
begin
  stream_open := began[g] & !closed(g) & !reset[g];
  a := array_of[g];
  if a = ARRAYS then
    if FIN & stream_open then end_without_drain(g); endif;
  elsif arr[a].drain = D_NONE & arr[a].segments = 0 & arr[a].pubs = 0 then
    if FIN & !end_made[g] & (stream_open | !FIX_OPEN) then end_without_drain(g); endif;
    release_array(a);
  elsif deleting & !FIX_DYING then
    array_of[g] := ARRAYS;
    clear_array(a);
  else
    arr[a].aborting := true;
    if deleting then arr[a].dying := true; endif;
    if arr[a].drain = D_NONE then
      make_drain(a, PLANS, true);
    elsif FIN & arr[a].segments = 0 & !end_made[g] then
      drain_ends_stream(a);
    endif;
  endif;
end;

procedure init();
begin
  for b : block_t do
    for c : cell_t do cell[b][c] := 0; endfor;
    block_owner[b] := FREE;
    undefine block_gen[b];
  endfor;
  for n : leaf_t do
    undefine node[n];
    node[n].count := 0;
    node[n].next := LEAVES;
    leaf_owner[n] := FREE;
    undefine leaf_gen[n];
    undefine shadow[n];
  endfor;
  for a : array_t do clear_array(a); endfor;
  for q : plan_t do clear_plan(plan[q]); endfor;
  undefine fresh;
  cuts := 0;
  taken := 0;
  ready_count := 0;
  undefine ready;
  clear_slot();
  extends := 0;
  undefine extend;
  finish_valid := false;
  undefine finish;
  done_valid := false;
  undefine done;
  end_count := 0;
  undefine end_queue;
  cut_count := 0;
  undefine cut_queue;
  undefine side_queue;
  for g : gen_t do
    array_of[g] := ARRAYS;
    next_seq[g] := 0;
    queued[g] := 0;
    fin_valid[g] := false;
    undefine fin_at[g];
    end_made[g] := false;
    began[g] := false;
    ended[g] := false;
    side_count[g] := 0;
    live[g] := g = 0;
    reset[g] := false;
    lane_bound[g] := false;
    sent[g] := 0;
    delivered[g] := 0;
    for u : unit_t do expect[g][u] := 0; endfor;
    undefine location[g];
  endfor;
  current := 0;
end;

procedure admit_init();
begin
  for f : admit_flow_t do
    admit_flow[f] := AF_LIVE;
    admit_drain[f] := AD_NONE;
    admit_pushed[f] := false;
  endfor;
  dying_used := 0;
  spill_used := 0;
  list_used := 0;
  slot_used := false;
end;

-- a request that can fill the dying table or the spill queue is held while that one is full; one
-- that cannot is held only without the fixes
function admitted(fills_dying : boolean; fills_spill : boolean) : boolean;
begin
  if fills_dying & dying_used = DYING_ENTRIES then return false; endif;
  if fills_spill & spill_used = SPILL_DEPTH then return false; endif;
  if !FIX_DYING_ROOM & dying_used = DYING_ENTRIES then return false; endif;
  if !FIX_SPILL_ROOM & spill_used = SPILL_DEPTH then return false; endif;
  return true;
end;

function quiet() : boolean;
begin
  return !live[0] & !live[1] & plans_valid() = 0 & ready_count = 0 & slot.state = S_IDLE
       & extends = 0 & !finish_valid & !done_valid & cut_count = 0 & end_count = 0
       & side_count[0] = 0 & side_count[1] = 0
       & forall a : array_t do !arr[a].used endforall;
end;

startstate "reset"
begin
  init();
  admit_init();
end;

rule "every flow deleted and every drain finished" quiet() ==>
begin
  for b : block_t do assert block_owner[b] = FREE "every block is freed"; endfor;
  for n : leaf_t do assert leaf_owner[n] = FREE "every index node is freed"; endfor;
  for g : gen_t do
    for u : unit_t do
      assert expect[g][u] = 0 | u < delivered[g] "every stored byte is delivered";
    endfor;
    assert end_made[g] = ended[g] & (FIN & began[g] -> ended[g]) "a stream end reaches the scanner";
  endfor;
  init();
end;

-- ingress: start, length, content variant and arrival port of the next packet
ruleset s : unit_t; length : 1..MAX_LEN; variant : 0..1; port : 0..1; fin : boolean do
  rule "packet"
    DATA & live[current] & !reset[current] & sent[current] < packet_limit(current)
    & s + length <= UNITS & s + length > next_seq[current]
    & (FIN | !fin) & !closed(current) & !out_of_window(current, s + length, fin)
    & (variant = 0 | overlaps(current, s, s + length))
    & free_plan() != PLANS & cut_count < CUT_DEPTH
    & walk_ready(current, array_of[current], s, s + length)
  ==>
  begin
    sent[current] := sent[current] + 1;
    lane_bound[current] := true;
    packet(current, s, s + length, variant, port, fin);
    settle_fin(current, fin);
  end;
end;

-- an in-order FIN of a direction without a lane changes nothing in cro_seg, so it is not generated
ruleset f : pos_t; port : 0..1 do
  rule "FIN without payload"
    DATA & FIN & live[current] & !reset[current] & sent[current] < packet_limit(current)
    & !closed(current) & f >= next_seq[current] & !out_of_window(current, f, true)
    & (lane_bound[current] | f > next_seq[current])
    & !(fin_valid[current] & fin_at[current] = f) & cut_count < CUT_DEPTH
  ==>
  begin
    sent[current] := sent[current] + 1;
    fin_only(current, f, port);
    settle_fin(current, true);
  end;
end;

-- the flow is deleted; gen 0 is replaced by gen 1 on the same tuple in the same operation
rule "delete flow"
  DATA & live[current]
==>
begin
  abort_pass(current, true);
  live[current] := false;
  if current = 0 then
    current := 1;
    live[1] := true;
  endif;
end;

-- the flow stays live after a valid RST but sends nothing more
rule "valid RST"
  DATA & FIN & live[current] & !reset[current]
==>
begin
  abort_pass(current, false);
  reset[current] := true;
end;

-- a store engine hands every write of its oldest plan to cro_mem
ruleset q : plan_t do
  rule "plan issued"
    may_issue(q)
  ==>
  var b : block_t;
      c : cell_t;
      n : leaf_t;
  begin
    for k : 0..MAX_LEN-1 do
      if k < plan[q].pieces then
        b := plan[q].piece[k].block;
        c := plan[q].piece[k].cell;
        assert block_owner[b] != FREE & block_gen[b] = plan[q].gen "a plan writes only live blocks";
        if plan[q].piece[k].kind != K_NEW then
          assert cell[b][c] = plan[q].piece[k].buffered "a compare reads the buffered byte";
        endif;
        if plan[q].piece[k].kind != K_CMP then cell[b][c] := plan[q].piece[k].value; endif;
      endif;
    endfor;
    for k : 0..NODE_WRITES-1 do
      if k < plan[q].writes then
        n := plan[q].write[k].leaf;
        assert leaf_owner[n] != FREE & leaf_gen[n] = plan[q].gen "a plan writes only live nodes";
        if plan[q].write[k].word = 0 then
          node[n].count := plan[q].write[k].count;
          node[n].next := plan[q].write[k].next;
        else
          node[n].entry[plan[q].write[k].word - 1] := plan[q].write[k].entry;
        endif;
      endif;
    endfor;
    for r2 : plan_t do
      if plan[r2].valid & plan[r2].rank > plan[q].rank then plan[r2].rank := plan[r2].rank - 1; endif;
    endfor;
    for a : array_t do
      if arr[a].used then
        for p : 0..PUB_DEPTH-1 do
          if p < arr[a].pubs then arr[a].pub[p].wait[q] := false; endif;
        endfor;
      endif;
    endfor;
    clear_plan(plan[q]);
  end;
end;

-- cro_seg publishes the oldest publication of an array once its plans have issued
ruleset a : array_t do
  rule "publish"
    arr[a].used & arr[a].pubs > 0
    & forall r : plan_t do !arr[a].pub[0].wait[r] endforall
  ==>
  var found : boolean;
  begin
    if arr[a].pub[0].push then
      assert arr[a].drain = D_PENDING "a push follows its drain";
      assert ready_count < READY_DEPTH "ready list overflow";
      ready[ready_count] := arr[a].pub[0].desc;
      ready_count := ready_count + 1;
      arr[a].drain := D_QUEUED;
    elsif arr[a].drain = D_QUEUED then
      found := false;
      for i : 0..READY_DEPTH-1 do
        if i < ready_count then
          if ready[i].owner = a & ready[i].gen = arr[a].gen then
            ready[i].stop := arr[a].pub[0].stop;
            ready[i].eos := arr[a].pub[0].eos;
            found := true;
          endif;
        endif;
      endfor;
      assert found "a queued drain is in the ready list";
    else
      assert arr[a].drain = D_RUNNING "an extend follows its push";
      assert extends < EXTEND_DEPTH "extend channel overflow";
      extend[extends].gen := arr[a].gen;
      extend[extends].owner := a;
      extend[extends].stop := arr[a].pub[0].stop;
      extend[extends].eos := arr[a].pub[0].eos;
      extends := extends + 1;
    endif;
    for p : 0..PUB_DEPTH-2 do
      if p + 1 < arr[a].pubs then arr[a].pub[p] := arr[a].pub[p+1]; endif;
    endfor;
    arr[a].pubs := arr[a].pubs - 1;
    undefine arr[a].pub[arr[a].pubs];
    if arr[a].drain = D_NONE then flush_or_release(a); endif;
  end;
end;

-- lane: the head of the cut-through queue is sent, or steps aside to wait for a context
ruleset aside : boolean do
  rule "lane takes a cut-through packet"
    cut_count > 0
    & (aside -> side_count[cut_queue[0].gen] < SIDE_DEPTH)
    & (!aside -> side_count[cut_queue[0].gen] = 0)
  ==>
  var h : cut_entry_t;
  begin
    h := cut_queue[0];
    for i : 0..CUT_DEPTH-2 do
      if i + 1 < cut_count then cut_queue[i] := cut_queue[i+1]; endif;
    endfor;
    cut_count := cut_count - 1;
    undefine cut_queue[cut_count];
    taken := taken + 1;
    if aside then
      side_queue[h.gen][side_count[h.gen]] := h;
      side_count[h.gen] := side_count[h.gen] + 1;
    else
      for u : unit_t do
        if h.start <= u & u < h.stop then deliver(h.gen, u, byte_value(u, h.variant), false); endif;
      endfor;
      if h.eos then end_stream(h.gen); endif;
    endif;
  end;
end;

ruleset g : gen_t do
  rule "context returns"
    side_count[g] > 0
  ==>
  var h : cut_entry_t;
  begin
    h := side_queue[g][0];
    for i : 0..SIDE_DEPTH-2 do
      if i + 1 < side_count[g] then side_queue[g][i] := side_queue[g][i+1]; endif;
    endfor;
    side_count[g] := side_count[g] - 1;
    undefine side_queue[g][side_count[g]];
    for u : unit_t do
      if h.start <= u & u < h.stop then deliver(g, u, byte_value(u, h.variant), false); endif;
    endfor;
    if h.eos then end_stream(g); endif;
  end;
end;

-- drain slot
-- stream ends go to the slot ahead of the ready list
rule "slot takes a stream end"
  slot.state = S_IDLE & end_count > 0
==>
begin
  slot.state := S_END;
  undefine slot.desc;
  slot.desc.gen := end_queue[0].gen;
  slot.desc.cut := end_queue[0].cut;
  for i : 0..END_DEPTH-2 do
    if i + 1 < end_count then end_queue[i] := end_queue[i+1]; endif;
  endfor;
  end_count := end_count - 1;
  undefine end_queue[end_count];
end;

rule "slot ends the stream"
  slot.state = S_END & taken >= slot.desc.cut & side_count[slot.desc.gen] = 0
==>
begin
  end_stream(slot.desc.gen);
  clear_slot();
end;

rule "slot pops the ready list"
  slot.state = S_IDLE & ready_count > 0 & end_count = 0
==>
begin
  slot.state := S_WAIT;
  slot.desc := ready[0];
  for i : 0..READY_DEPTH-2 do
    if i + 1 < ready_count then ready[i] := ready[i+1]; endif;
  endfor;
  ready_count := ready_count - 1;
  undefine ready[ready_count];
  assert arr[slot.desc.owner].used & arr[slot.desc.owner].gen = slot.desc.gen
         & arr[slot.desc.owner].drain = D_QUEUED "a popped drain is queued";
  arr[slot.desc.owner].drain := D_RUNNING;
end;

rule "slot starts its drain"
  slot.state = S_WAIT & taken >= slot.desc.cut
  & (!FIX_SIDE | side_count[slot.desc.gen] = 0)
==>
begin
  slot.state := S_RUN;
  slot.stop := slot.desc.stop;
  slot.pos := slot.desc.start;
  slot.gap := slot.desc.gap;
  slot.eos := slot.desc.eos;
  slot.leaf := slot.desc.head;
  assert leaf_owner[slot.leaf] = DRAIN & leaf_gen[slot.leaf] = slot.desc.gen "a drain reads its own leaf";
  slot.snap := node[slot.leaf];
  slot.index := 0;
  slot.offset := 0;
end;

rule "slot reads on"
  slot.state = S_RUN & slot.pos < slot.stop
==>
var g : gen_t;
    b : block_t;
    c : 0..2*BLOCK_UNITS;
    n : leaf_ref_t;
begin
  g := slot.desc.gen;
  if slot.index < slot.snap.count then
    b := slot.snap.entry[slot.index].block;
    if slot.offset < slot.snap.entry[slot.index].bytes then
      c := slot.snap.entry[slot.index].first + slot.offset;
      assert c < BLOCK_UNITS "a leaf entry stays inside its block";
      assert block_owner[b] = DRAIN & block_gen[b] = g "a drain reads only blocks it owns";
      deliver(g, slot.pos, cell[b][c], slot.gap);
      slot.gap := false;
      slot.pos := slot.pos + 1;
      slot.offset := slot.offset + 1;
    else
      free_block(b, g);
      slot.index := slot.index + 1;
      slot.offset := 0;
    endif;
  else
    n := slot.snap.next;
    assert n != LEAVES "a drain finds an entry for every byte before its stop";
    assert leaf_owner[n] = DRAIN & leaf_gen[n] = g "a drain reads its own leaf";
    free_leaf(slot.leaf, g);
    slot.leaf := n;
    slot.snap := node[n];
    slot.index := 0;
    slot.offset := 0;
  endif;
end;

rule "slot reports drain-done"
  slot.state = S_RUN & slot.pos = slot.stop & !done_valid
==>
begin
  done_valid := true;
  done.gen := slot.desc.gen;
  done.owner := slot.desc.owner;
  done.stop := slot.stop;
  done.eos := slot.eos;
  if slot.eos then end_stream(slot.desc.gen); endif;
  slot.state := S_DONE;
end;

rule "slot takes an extend"
  extends > 0
==>
begin
  assert slot.state != S_IDLE
         & extend[0].gen = slot.desc.gen & extend[0].owner = slot.desc.owner
         "an extend is for the running drain";
  if slot.state = S_WAIT then
    -- popped but not started: the first leaf read comes later
    assert extend[0].stop >= slot.desc.stop "extends move the stop forward";
    slot.desc.stop := extend[0].stop;
    slot.desc.eos := extend[0].eos;
  else
    assert extend[0].stop >= slot.stop "extends move the stop forward";
    assert !slot.eos "nothing extends a drain that ends the stream";
    slot.stop := extend[0].stop;
    slot.eos := extend[0].eos;
    assert leaf_owner[slot.leaf] = DRAIN & leaf_gen[slot.leaf] = slot.desc.gen "a drain reads its own leaf";
    slot.snap := node[slot.leaf];
    slot.state := S_RUN;
  endif;
  for i : 0..EXTEND_DEPTH-2 do
    if i + 1 < extends then extend[i] := extend[i+1]; endif;
  endfor;
  extends := extends - 1;
  undefine extend[extends];
end;

rule "slot takes finish"
  finish_valid
==>
begin
  assert slot.state = S_DONE & finish.gen = slot.desc.gen & finish.owner = slot.desc.owner
         "finish is for the drain that reported done";
  assert slot.index < slot.snap.count "the tail block is in the current leaf";
  free_block(slot.snap.entry[slot.index].block, slot.desc.gen);
  free_leaf(slot.leaf, slot.desc.gen);
  finish_valid := false;
  undefine finish;
  clear_slot();
end;

-- SEG_DRAIN_END through the lookup pipeline
rule "cro_seg takes drain-done"
  done_valid & !finish_valid
==>
var a : array_ref_t;
begin
  if FIX_GEN then
    a := done.owner;
    if !arr[a].used then
      a := ARRAYS;
    elsif arr[a].gen != done.gen then
      a := ARRAYS;
    endif;
  else
    a := array_of[current];
  endif;
  if a != ARRAYS then
    assert arr[a].drain = D_RUNNING "drain-done is for a running drain";
    assert arr[a].stop >= done.stop "drain-done never passes the stop";
    if arr[a].stop = done.stop & arr[a].eos = done.eos then
      finish_valid := true;
      finish.gen := arr[a].gen;
      finish.owner := a;
      arr[a].drain := D_NONE;
      undefine arr[a].start;
      undefine arr[a].eos;
      flush_or_release(a);
      settle_fin(done.gen, false);
    endif;
  endif;
  done_valid := false;
  undefine done;
end;

-- admission: each flow pushes one drain, which goes through the spill queue and the ready list
-- to the one slot, and the flow may be deleted at any time
ruleset f : admit_flow_t do
  rule "a report pushes a drain"
    ADMIT & admit_flow[f] = AF_LIVE & !admit_pushed[f] & admitted(false, true)
  ==>
  begin
    admit_pushed[f] := true;
    admit_drain[f] := AD_SPILL;
    spill_used := spill_used + 1;
  end;

  rule "a link threads the drain into the ready list"
    ADMIT & admit_drain[f] = AD_SPILL & list_used < LIST_DEPTH & admitted(false, false)
  ==>
  begin
    admit_drain[f] := AD_LIST;
    spill_used := spill_used - 1;
    list_used := list_used + 1;
  end;

  rule "the slot pops the drain"
    ADMIT & admit_drain[f] = AD_LIST & !slot_used & admitted(false, false)
  ==>
  begin
    admit_drain[f] := AD_SLOT;
    list_used := list_used - 1;
    slot_used := true;
  end;

  rule "the slot reports drain-done"
    ADMIT & admit_drain[f] = AD_SLOT
  ==>
  begin
    admit_drain[f] := AD_DONE;
  end;

  rule "cro_seg takes the drain-done and finishes"
    ADMIT & admit_drain[f] = AD_DONE & admitted(false, false)
  ==>
  begin
    admit_drain[f] := AD_NONE;
    slot_used := false;
    if admit_flow[f] = AF_DYING then
      admit_flow[f] := AF_GONE;
      dying_used := dying_used - 1;
    endif;
  end;

  rule "the flow is deleted"
    ADMIT & admit_flow[f] = AF_LIVE & admit_pushed[f]
  ==>
  begin
    admit_flow[f] := AF_DELETE;
  end;

  -- with the fix a deletion that finds the table full waits in a queue of its own
  rule "cro_seg takes the deletion"
    ADMIT & admit_flow[f] = AF_DELETE & (FIX_DYING_ROOM | admitted(true, false))
  ==>
  begin
    if admit_drain[f] = AD_NONE then
      admit_flow[f] := AF_GONE;
    elsif dying_used = DYING_ENTRIES then
      admit_flow[f] := AF_WAIT;
    else
      admit_flow[f] := AF_DYING;
      dying_used := dying_used + 1;
    endif;
  end;

  rule "the waiting deletion finds room"
    ADMIT & admit_flow[f] = AF_WAIT & (admit_drain[f] = AD_NONE | dying_used < DYING_ENTRIES)
  ==>
  begin
    if admit_drain[f] = AD_NONE then
      admit_flow[f] := AF_GONE;
    else
      admit_flow[f] := AF_DYING;
      dying_used := dying_used + 1;
    endif;
  end;
end;

rule "every flow gone, the next round starts"
  ADMIT & forall f : admit_flow_t do admit_flow[f] = AF_GONE endforall
==>
begin
  admit_init();
end;

invariant "the dying table holds the dying flows"
  dying_used = (0 + (admit_flow[0] = AF_DYING ? 1 : 0) + (admit_flow[1] = AF_DYING ? 1 : 0));

-- a closed segment queued behind the drain may touch the entry before it
invariant "segments are sorted, disjoint and not adjacent"
  forall a : array_t do
    arr[a].used ->
      forall i : 0..SEG_SLOTS-1 do
        i < arr[a].segments ->
          (arr[a].seg[i].start < arr[a].seg[i].stop
           & (arr[a].drain = D_NONE -> arr[a].seg[i].start > next_seq[arr[a].gen])
           & (arr[a].drain != D_NONE -> arr[a].seg[i].start >= arr[a].stop)
           & (arr[a].seg[i].start <= next_seq[arr[a].gen] -> arr[a].seg[i].stop <= next_seq[arr[a].gen])
           & (i + 1 < arr[a].segments ->
                (arr[a].seg[i].stop < arr[a].seg[i+1].start
                 | (arr[a].seg[i].stop = arr[a].seg[i+1].start
                    & arr[a].seg[i+1].start <= next_seq[arr[a].gen])))
           & (i = 0 & arr[a].drain != D_NONE & arr[a].seg[i].start = arr[a].stop ->
                arr[a].seg[i].start <= next_seq[arr[a].gen]))
      endforall
  endforall;

invariant "an array uses at most its entries"
  forall a : array_t do arr[a].used -> entries_used(a) <= ENTRIES endforall;

invariant "a FIN that the in-order point reaches ends the stream"
  forall g : gen_t do
    (fin_valid[g] & next_seq[g] >= fin_at[g]
     & (array_of[g] = ARRAYS
        | (arr[array_of[g]].segments = 0 & arr[array_of[g]].drain = D_NONE)))
    -> end_made[g]
  endforall;

invariant "a stream end reaches the scanner only for a stream that began"
  forall g : gen_t do ended[g] -> began[g] endforall;

invariant "a block is free or owned by exactly one segment or drain"
  forall b : block_t do
    block_owner[b] = FREE | !isundefined(block_gen[b])
  endforall;

cover "merge while the head segment drains"
  !DATA | (slot.state = S_RUN & slot.snap.next != LEAVES);

cover "drain-done ignored"
  !DATA | (done_valid & arr[done.owner].used & arr[done.owner].stop > done.stop);

cover "compare waits for an earlier plan"
  !DATA | (exists q : plan_t do
    plan[q].valid & !may_issue(q)
    & exists k : 0..MAX_LEN-1 do k < plan[q].pieces & plan[q].piece[k].kind != K_NEW endexists
  endexists);

cover "drain waits for a burst in the side queue"
  !DATA | (slot.state = S_WAIT & taken >= slot.desc.cut & side_count[slot.desc.gen] > 0);

cover "dying array drains while the new flow runs"
  !DATA | (live[1] & exists a : array_t do
    arr[a].used & arr[a].dying & arr[a].drain = D_RUNNING
  endexists);

cover "extend merged into a queued drain"
  !DATA | (exists a : array_t do
    arr[a].used & arr[a].drain = D_QUEUED & arr[a].pubs > 0
  endexists);

cover "a closed segment waits behind the drain"
  !DATA | !FIX_CLOSE | exists a : array_t do
    arr[a].used & arr[a].segments > 0 & arr[a].seg[0].start <= next_seq[arr[a].gen]
  endexists;

-- reached only where a closed segment can fill every entry
cover "in-order bytes skipped behind a closed segment"
  !DATA | !FIX_CLOSE | RANGE > 1 | exists g : gen_t do queued[g] < next_seq[g] endexists;

cover "a drain ends the stream"
  !DATA | !FIN | (slot.state = S_DONE & slot.eos);

cover "a stream end without a drain"
  !DATA | !FIN | slot.state = S_END;

cover "a cut-through packet ends the stream"
  !DATA | !FIN | exists i : 0..CUT_DEPTH-1 do i < cut_count & cut_queue[i].eos endexists;

cover "a held FIN alone keeps an array"
  !DATA | !FIN | exists a : array_t do
    arr[a].used & arr[a].segments = 0 & arr[a].drain = D_NONE & !began[arr[a].gen]
  endexists;

cover "a drain ends the stream with abort"
  !DATA | !FIN | (slot.state = S_DONE & slot.eos & !closed(slot.desc.gen));

cover "an abort without a drain"
  !DATA | !FIN | (slot.state = S_END & !closed(slot.desc.gen));

cover "a deletion waits for the dying table"
  !ADMIT | exists f : admit_flow_t do admit_flow[f] = AF_WAIT endexists;

cover "a drain waits in a full spill queue"
  !ADMIT | spill_used = SPILL_DEPTH;
