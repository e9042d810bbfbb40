const
  -- false gives the protocol before the review fixes
  FIX_CLAIM : true;
  FIX_REHOME : true;
  FIX_CLEAR : true;

  FLOWS : 4;
  BUCKETS : 4;
  CHAIN : 2;
  STASH : 2;
  LINES : 2;
  MISSES : 2;
  DEPTH : 2;
  WRITEBACKS : 1;
  MEMOPS : 3;
  CHANNEL : 2;
  REQUESTS : 2;
  LIMIT_A : 1;
  LIMIT_B : 2;
  LIMIT_C : 1;
  LIMIT_F : 0;
  MAXVER : 4;

type
  flow_t : 0..FLOWS-1;
  bucket_t : 0..BUCKETS-1;
  slot_t : 0..BUCKETS+STASH-1;
  stash_t : BUCKETS..BUCKETS+STASH-1;
  line_t : 0..LINES-1;
  miss_t : 0..MISSES-1;
  wb_t : 0..WRITEBACKS-1;
  version_t : 0..MAXVER;
  seq_t : 0..REQUESTS-1;
  kind_t : enum { TOUCH, DELETE };

  record_t : record
    valid : boolean;
    key : flow_t;
    version : version_t;
  end;

  -- cro_mem
  mem_op_t : record
    write : boolean;
    bucket : bucket_t;
    data : record_t;
    engine : boolean;
    miss : miss_t;
  end;

  -- fcache
  line_entry_t : record
    used : boolean;
    key : flow_t;
    data : record_t;
    dirty : boolean;
    pin : boolean;
    home : slot_t;
  end;

  wb_entry_t : record
    used : boolean;
    key : flow_t;
    data : record_t;
    home : slot_t;
  end;

  miss_state_t : enum { M_FREE, M_WBWAIT, M_LOOKUP, M_FILLED, M_REPLAY };
  result_t : enum { FOUND, CREATED, REFUSED, ABSENT };

  miss_entry_t : record
    state : miss_state_t;
    key : flow_t;
    count : 0..DEPTH;
    kind : array[0..DEPTH-1] of kind_t;
    seq : array[0..DEPTH-1] of seq_t;
    result : result_t;
    home : slot_t;
    data : record_t;
    pin : boolean;
  end;

  -- table engine
  lookup_state_t : enum { L_IDLE, L_WAIT, L_READ };

  lookup_t : record
    state : lookup_state_t;
    stale : boolean;
    got : array[0..1] of boolean;
    data : array[0..1] of record_t;
  end;

  through_t : record
    pending : boolean;
    bucket : bucket_t;
    data : record_t;
  end;

  disp_state_t : enum { D_IDLE, D_READ, D_ALTREAD, D_VICTIM_ACK, D_VICTIM_READ,
                        D_MOVER_ACK };

  -- victim i sits in target (i = 0) or in dest[i-1] and moves to dest[i]
  disp_t : record
    state : disp_state_t;
    from : stash_t;
    mover : flow_t;
    target : bucket_t;
    depth : 0..CHAIN;
    cur : 0..CHAIN-1;
    vic : array[0..CHAIN-1] of flow_t;
    dest : array[0..CHAIN-1] of bucket_t;
  end;

  -- engine to fcache, in order
  msg_kind_t : enum { FILL, REHOME, REPORT };

  msg_t : record
    kind : msg_kind_t;
    miss : miss_t;
    result : result_t;
    home : slot_t;
    data : record_t;
    flow : flow_t;
  end;

  ack_kind_t : enum { ACK_NONE, ACK_DATA, ACK_REFUSED };

  slot_view_t : array[slot_t] of record_t;
  owner_t : 0..FLOWS;

var
  store : array[slot_t] of record_t;
  memq : array[0..MEMOPS-1] of mem_op_t;
  memcount : 0..MEMOPS;

  line : array[line_t] of line_entry_t;
  wb : array[wb_t] of wb_entry_t;
  miss : array[miss_t] of miss_entry_t;

  lookup : array[miss_t] of lookup_t;
  through : array[miss_t] of through_t;
  lock : array[bucket_t] of boolean;
  disp : disp_t;
  got : array[bucket_t] of boolean;
  seen : array[bucket_t] of record_t;

  chan : array[0..CHANNEL-1] of msg_t;
  chancount : 0..CHANNEL;
  ack_full : boolean;
  ack_flow : flow_t;
  ack_kind : ack_kind_t;
  ack_data : record_t;

  -- ghost state for the checks
  issued : array[flow_t] of 0..REQUESTS;
  processed : array[flow_t] of 0..REQUESTS;
  newest : array[flow_t] of version_t;
  live : array[flow_t] of boolean;

-- helpers

-- A in b0 b1, B in b1 b2, C in b0 b1, F in b2 b3
function candidate(f : flow_t; i : 0..1) : bucket_t;
begin
  switch f
  case 1: return 1 + i;
  case 3: return 2 + i;
  else return i;
  endswitch;
end;

function limit(f : flow_t) : 0..REQUESTS;
begin
  switch f
  case 0: return LIMIT_A;
  case 1: return LIMIT_B;
  case 2: return LIMIT_C;
  else return LIMIT_F;
  endswitch;
end;

function is_candidate(f : flow_t; b : bucket_t) : boolean;
begin
  return candidate(f, 0) = b | candidate(f, 1) = b;
end;

function other_candidate(f : flow_t; b : bucket_t) : bucket_t;
begin
  if candidate(f, 0) = b then return candidate(f, 1); else return candidate(f, 0); endif;
end;

procedure clear_record(var r : record_t);
begin
  r.valid := false;
  undefine r.key;
  undefine r.version;
end;

procedure make_record(var r : record_t; f : flow_t; v : version_t);
begin
  r.valid := true;
  r.key := f;
  r.version := v;
end;

function claimed(b : bucket_t) : boolean;
begin
  return FIX_CLAIM & exists m : miss_t do through[m].pending & through[m].bucket = b endexists;
end;

function reserved(b : bucket_t) : boolean;
begin
  return lock[b] | claimed(b);
end;

-- a claim or lock taken on a bucket makes every lookup reading it re-read
procedure mark_stale(b : bucket_t; self : miss_t; skip_self : boolean);
begin
  for m : miss_t do
    if lookup[m].state = L_READ & is_candidate(miss[m].key, b) & !(skip_self & m = self) then
      lookup[m].stale := true;
    endif;
  endfor;
end;

-- cro_mem
procedure mem_push(w : boolean; b : bucket_t; d : record_t; e : boolean; m : miss_t);
begin
  assert memcount < MEMOPS "cro_mem queue overflow";
  memq[memcount].write := w;
  memq[memcount].bucket := b;
  if w then
    memq[memcount].data := d;
    undefine memq[memcount].engine;
    undefine memq[memcount].miss;
  else
    undefine memq[memcount].data;
    memq[memcount].engine := e;
    if e then undefine memq[memcount].miss; else memq[memcount].miss := m; endif;
  endif;
  memcount := memcount + 1;
end;

procedure mem_write(b : bucket_t; d : record_t);
var m : miss_t;
begin
  undefine m;
  mem_push(true, b, d, false, m);
end;

procedure mem_read(b : bucket_t; e : boolean; m : miss_t);
var d : record_t;
begin
  undefine d;
  mem_push(false, b, d, e, m);
end;

-- engine to fcache
procedure send(m : msg_t);
begin
  assert chancount < CHANNEL "channel overflow";
  chan[chancount] := m;
  chancount := chancount + 1;
end;

procedure send_fill(m : miss_t; r : result_t; h : slot_t; d : record_t);
var msg : msg_t;
begin
  undefine msg;
  msg.kind := FILL;
  msg.miss := m;
  msg.result := r;
  if r = FOUND | r = CREATED then
    msg.home := h;
    msg.data := d;
  endif;
  send(msg);
end;

procedure send_rehome(f : flow_t; h : slot_t);
var msg : msg_t;
begin
  undefine msg;
  msg.kind := REHOME;
  msg.flow := f;
  msg.home := h;
  send(msg);
end;

procedure send_report();
var msg : msg_t;
begin
  undefine msg;
  msg.kind := REPORT;
  send(msg);
end;

procedure send_ack(f : flow_t; k : ack_kind_t; d : record_t);
begin
  assert !ack_full "second rehome acknowledgement outstanding";
  ack_full := true;
  ack_flow := f;
  ack_kind := k;
  if k = ACK_DATA then ack_data := d; else undefine ack_data; endif;
end;

procedure take_ack();
begin
  ack_full := false;
  undefine ack_flow;
  undefine ack_kind;
  undefine ack_data;
end;

-- fcache lookups
function line_of(f : flow_t) : 0..LINES;
begin
  for l : line_t do
    if line[l].used & line[l].key = f then return l; endif;
  endfor;
  return LINES;
end;

function wb_of(f : flow_t) : 0..WRITEBACKS;
begin
  for w : wb_t do
    if wb[w].used & wb[w].key = f then return w; endif;
  endfor;
  return WRITEBACKS;
end;

function miss_of(f : flow_t) : 0..MISSES;
begin
  for m : miss_t do
    if miss[m].state != M_FREE & miss[m].key = f then return m; endif;
  endfor;
  return MISSES;
end;

-- a fill that has arrived but has no line yet
function filled_of(f : flow_t) : 0..MISSES;
begin
  for m : miss_t do
    if miss[m].state = M_FILLED & miss[m].key = f
       & (miss[m].result = FOUND | miss[m].result = CREATED) then return m; endif;
  endfor;
  return MISSES;
end;

function free_wb() : 0..WRITEBACKS;
begin
  for w : wb_t do
    if !wb[w].used then return w; endif;
  endfor;
  return WRITEBACKS;
end;

procedure clear_line(l : line_t);
begin
  line[l].used := false;
  undefine line[l].key;
  undefine line[l].data;
  undefine line[l].dirty;
  undefine line[l].pin;
  undefine line[l].home;
end;

procedure clear_wb(w : wb_t);
begin
  wb[w].used := false;
  undefine wb[w].key;
  undefine wb[w].data;
  undefine wb[w].home;
end;

procedure clear_miss(m : miss_t);
begin
  undefine miss[m];
  miss[m].state := M_FREE;
end;

function evictable(l : line_t) : boolean;
begin
  if !line[l].used then return true; endif;
  if line[l].pin | miss_of(line[l].key) != MISSES then return false; endif;
  return !line[l].dirty | free_wb() != WRITEBACKS;
end;

procedure evict(l : line_t);
var w : 0..WRITEBACKS;
begin
  if line[l].used then
    if line[l].dirty then
      w := free_wb();
      wb[w].used := true;
      wb[w].key := line[l].key;
      wb[w].data := line[l].data;
      wb[w].home := line[l].home;
    endif;
    clear_line(l);
  endif;
end;

-- one request applied to a resident record
procedure apply(l : line_t; k : kind_t; s : seq_t);
var f : flow_t;
begin
  f := line[l].key;
  assert s = processed[f] "request processed out of order";
  processed[f] := processed[f] + 1;
  if k = TOUCH then
    newest[f] := newest[f] + 1;
    live[f] := true;
    make_record(line[l].data, f, newest[f]);
    line[l].dirty := true;
  elsif line[l].data.valid then
    clear_record(line[l].data);
    live[f] := false;
    line[l].dirty := true;
  endif;
end;

procedure answer_head(m : miss_t);
var f : flow_t;
begin
  f := miss[m].key;
  assert miss[m].seq[0] = processed[f] "request processed out of order";
  processed[f] := processed[f] + 1;
end;

procedure pop_head(m : miss_t);
begin
  for i : 0..DEPTH-2 do
    if i + 1 < miss[m].count then
      miss[m].kind[i] := miss[m].kind[i+1];
      miss[m].seq[i] := miss[m].seq[i+1];
    else
      undefine miss[m].kind[i];
      undefine miss[m].seq[i];
    endif;
  endfor;
  undefine miss[m].kind[DEPTH-1];
  undefine miss[m].seq[DEPTH-1];
  miss[m].count := miss[m].count - 1;
end;

procedure start_lookup(m : miss_t);
begin
  miss[m].state := M_LOOKUP;
  undefine miss[m].result;
  undefine miss[m].home;
  undefine miss[m].data;
  undefine miss[m].pin;
  lookup[m].state := L_WAIT;
end;

procedure clear_lookup(m : miss_t);
begin
  undefine lookup[m];
  lookup[m].state := L_IDLE;
end;

procedure clear_disp();
begin
  undefine disp;
  disp.state := D_IDLE;
  for b : bucket_t do
    lock[b] := false;
    got[b] := false;
    undefine seen[b];
  endfor;
end;

-- where a flow's current record may be held other than its home slot
function cached(f : flow_t) : boolean;
begin
  if line_of(f) != LINES | wb_of(f) != WRITEBACKS then return true; endif;
  if ack_full then
    if ack_kind = ACK_DATA & ack_flow = f then return true; endif;
  endif;
  for m : miss_t do
    if miss[m].state = M_FILLED & miss[m].key = f
       & (miss[m].result = FOUND | miss[m].result = CREATED) then return true; endif;
  endfor;
  for i : 0..CHANNEL-1 do
    if i < chancount then
      if chan[i].kind = FILL & miss[chan[i].miss].key = f
         & (chan[i].result = FOUND | chan[i].result = CREATED) then return true; endif;
    endif;
  endfor;
  return false;
end;

function views() : slot_view_t;
var v : slot_view_t;
begin
  v := store;
  for i : 0..MEMOPS-1 do
    if i < memcount then
      if memq[i].write then v[memq[i].bucket] := memq[i].data; endif;
    endif;
  endfor;
  return v;
end;

function settled(s : slot_t) : boolean;
begin
  if s < BUCKETS then return !lock[s]; endif;
  return disp.state = D_IDLE | disp.from != s;
end;

procedure note(var owner : owner_t; var clash : boolean; f : flow_t);
begin
  if owner = FLOWS then
    owner := f;
  elsif owner != f then
    clash := true;
  endif;
end;

-- every holder that names a slot as a record's home must agree on the record
function slots_shared() : boolean;
var v : slot_view_t;
    owner : owner_t;
    clash : boolean;
begin
  v := views();
  clash := false;
  for s : slot_t do
    if settled(s) then
      owner := FLOWS;
      if v[s].valid then note(owner, clash, v[s].key); endif;
      for l : line_t do
        if line[l].used then
          if line[l].home = s then note(owner, clash, line[l].key); endif;
        endif;
      endfor;
      for w : wb_t do
        if wb[w].used then
          if wb[w].home = s then note(owner, clash, wb[w].key); endif;
        endif;
      endfor;
      for m : miss_t do
        if miss[m].state = M_FILLED & (miss[m].result = FOUND | miss[m].result = CREATED) then
          if miss[m].home = s then note(owner, clash, miss[m].key); endif;
        endif;
        if through[m].pending then
          if through[m].bucket = s then note(owner, clash, through[m].data.key); endif;
        endif;
      endfor;
      for i : 0..CHANNEL-1 do
        if i < chancount then
          if chan[i].kind = FILL & (chan[i].result = FOUND | chan[i].result = CREATED) then
            if chan[i].home = s then note(owner, clash, miss[chan[i].miss].key); endif;
          endif;
        endif;
      endfor;
    endif;
  endfor;
  return clash;
end;

-- a record in a locked bucket, or held by the engine, is being moved
function homes_wrong() : boolean;
var v : slot_view_t;
    n : array[flow_t] of 0..BUCKETS+STASH+MISSES;
    moved : array[flow_t] of boolean;
begin
  v := views();
  for f : flow_t do
    n[f] := 0;
    moved[f] := false;
  endfor;
  for s : slot_t do
    if v[s].valid then
      if settled(s) then
        n[v[s].key] := n[v[s].key] + 1;
      else
        moved[v[s].key] := true;
      endif;
    endif;
  endfor;
  for m : miss_t do
    if through[m].pending then
      n[through[m].data.key] := n[through[m].data.key] + 1;
    endif;
  endfor;
  for f : flow_t do
    if moved[f] then
      if n[f] > 0 then return true; endif;
    else
      if n[f] > 1 | (live[f] & n[f] = 0) then return true; endif;
      if !live[f] & n[f] = 1 then
        if !cached(f) then return true; endif;
      endif;
    endif;
  endfor;
  for l : line_t do
    if line[l].used then
      if settled(line[l].home) then
        if !v[line[l].home].valid then
          if !exists m : miss_t do through[m].pending & through[m].bucket = line[l].home endexists then
            return true;
          endif;
        elsif v[line[l].home].key != line[l].key then
          return true;
        endif;
      endif;
    endif;
  endfor;
  return false;
end;

function stale_home() : boolean;
var v : slot_view_t;
begin
  v := views();
  for m : miss_t do
    if through[m].pending then v[through[m].bucket] := through[m].data; endif;
  endfor;
  for s : slot_t do
    if v[s].valid & settled(s) then
      if live[v[s].key] & !cached(v[s].key)
         & v[s].version != newest[v[s].key] then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

procedure init();
begin
  for s : slot_t do clear_record(store[s]); endfor;
  undefine memq;
  memcount := 0;
  for l : line_t do clear_line(l); endfor;
  for w : wb_t do clear_wb(w); endfor;
  for m : miss_t do
    clear_miss(m);
    clear_lookup(m);
    undefine through[m];
    through[m].pending := false;
  endfor;
  clear_disp();
  undefine chan;
  chancount := 0;
  take_ack();
  for f : flow_t do
    issued[f] := 0;
    processed[f] := 0;
    newest[f] := 0;
    live[f] := false;
  endfor;
  -- F never has a request and starts in b2
  make_record(store[2], 3, 0);
  live[3] := true;
end;

function all_done() : boolean;
begin
  return (forall f : flow_t do processed[f] = limit(f) endforall)
       & memcount = 0 & chancount = 0 & !ack_full & disp.state = D_IDLE
       & (forall w : wb_t do !wb[w].used endforall)
       & (forall m : miss_t do miss[m].state = M_FREE & !through[m].pending endforall);
end;

function lookup_found(m : miss_t) : boolean;
begin
  for i : 0..1 do
    if lookup[m].data[i].valid then
      if lookup[m].data[i].key = miss[m].key then return true; endif;
    endif;
  endfor;
  for s : stash_t do
    if store[s].valid then
      if store[s].key = miss[m].key then return true; endif;
    endif;
  endfor;
  return false;
end;

function lookup_home(m : miss_t) : slot_t;
begin
  for i : 0..1 do
    if lookup[m].data[i].valid then
      if lookup[m].data[i].key = miss[m].key then return candidate(miss[m].key, i); endif;
    endif;
  endfor;
  for s : stash_t do
    if store[s].valid then
      if store[s].key = miss[m].key then return s; endif;
    endif;
  endfor;
  error "lookup_home without a record";
end;

function lookup_free(m : miss_t) : boolean;
begin
  return !lookup[m].data[0].valid | !lookup[m].data[1].valid;
end;

startstate "reset"
begin
  init();
end;

rule "all requests done" all_done() ==>
begin
  init();
end;

-- requests from the lookup pipeline

function free_miss() : 0..MISSES;
begin
  for m : miss_t do
    if miss[m].state = M_FREE then return m; endif;
  endfor;
  return MISSES;
end;

function can_accept(f : flow_t) : boolean;
var m : 0..MISSES;
begin
  m := miss_of(f);
  if m != MISSES then return miss[m].count < DEPTH; endif;
  return line_of(f) != LINES | free_miss() != MISSES;
end;

-- every flow opens with a touch and its second request is a delete
function may_issue(f : flow_t; k : kind_t) : boolean;
begin
  return (k = TOUCH) = (issued[f] = 0);
end;

ruleset f : flow_t; k : kind_t do
  rule "request arrives"
    issued[f] < limit(f) & can_accept(f) & may_issue(f, k)
  ==>
  var l : 0..LINES;
      m : 0..MISSES;
      s : seq_t;
  begin
    s := issued[f];
    m := miss_of(f);
    l := line_of(f);
    if m != MISSES then
      miss[m].kind[miss[m].count] := k;
      miss[m].seq[miss[m].count] := s;
      miss[m].count := miss[m].count + 1;
    elsif l != LINES then
      apply(l, k, s);
    else
      m := free_miss();
      miss[m].key := f;
      miss[m].count := 1;
      miss[m].kind[0] := k;
      miss[m].seq[0] := s;
      if wb_of(f) != WRITEBACKS then
        miss[m].state := M_WBWAIT;
      else
        start_lookup(m);
      endif;
    endif;
    issued[f] := issued[f] + 1;
  end;
end;

-- fcache

ruleset m : miss_t do
  rule "miss waits for its write-back to issue"
    miss[m].state = M_WBWAIT & wb_of(miss[m].key) = WRITEBACKS
  ==>
  begin
    start_lookup(m);
  end;

  rule "replay merged request"
    miss[m].state = M_REPLAY
  ==>
  var l : 0..LINES;
  begin
    l := line_of(miss[m].key);
    assert l != LINES "replaying entry lost its line";
    apply(l, miss[m].kind[0], miss[m].seq[0]);
    pop_head(m);
    if miss[m].count = 0 then clear_miss(m); endif;
  end;

  rule "answer request without a record"
    miss[m].state = M_FILLED & (miss[m].result = REFUSED | miss[m].result = ABSENT)
  ==>
  begin
    if miss[m].result = ABSENT & miss[m].kind[0] = TOUCH then
      start_lookup(m);
    else
      answer_head(m);
      pop_head(m);
      miss[m].result := ABSENT;
      if miss[m].count = 0 then clear_miss(m); endif;
    endif;
  end;

  ruleset l : line_t do
    rule "fill installs line"
      miss[m].state = M_FILLED & (miss[m].result = FOUND | miss[m].result = CREATED)
      & evictable(l)
    ==>
    begin
      evict(l);
      line[l].used := true;
      line[l].key := miss[m].key;
      line[l].data := miss[m].data;
      line[l].dirty := false;
      line[l].pin := miss[m].pin;
      line[l].home := miss[m].home;
      miss[m].state := M_REPLAY;
      undefine miss[m].result;
      undefine miss[m].home;
      undefine miss[m].data;
      undefine miss[m].pin;
    end;
  end;
end;

ruleset l : line_t do
  rule "evict line"
    line[l].used & evictable(l)
  ==>
  begin
    evict(l);
  end;
end;

ruleset w : wb_t do
  rule "write-back issues"
    wb[w].used & (wb[w].home >= BUCKETS | memcount < MEMOPS)
  ==>
  begin
    if wb[w].home < BUCKETS then
      mem_write(wb[w].home, wb[w].data);
    else
      store[wb[w].home] := wb[w].data;
    endif;
    clear_wb(w);
  end;
end;

rule "fcache takes message"
  chancount > 0 & !(chan[0].kind = REHOME & ack_full)
==>
var msg : msg_t;
    m : miss_t;
    l : 0..LINES;
    w : 0..WRITEBACKS;
    none : record_t;
begin
  msg := chan[0];
  for i : 0..CHANNEL-2 do chan[i] := chan[i+1]; endfor;
  undefine chan[CHANNEL-1];
  chancount := chancount - 1;
  undefine none;

  switch msg.kind
  case FILL:
    m := msg.miss;
    assert miss[m].state = M_LOOKUP "fill for a miss entry that is not waiting";
    if msg.result = FOUND then
      assert msg.data.version = newest[miss[m].key] "fill brings a stale record";
    endif;
    miss[m].state := M_FILLED;
    miss[m].result := msg.result;
    if msg.result = FOUND | msg.result = CREATED then
      miss[m].home := msg.home;
      miss[m].data := msg.data;
      miss[m].pin := false;
    endif;

  case REHOME:
    l := line_of(msg.flow);
    w := wb_of(msg.flow);
    if FIX_REHOME then
      if l != LINES then
        if line[l].data.valid then
          line[l].home := msg.home;
          line[l].pin := true;
          send_ack(msg.flow, ACK_DATA, line[l].data);
        else
          send_ack(msg.flow, ACK_REFUSED, none);
        endif;
      elsif w != WRITEBACKS then
        if wb[w].data.valid then
          send_ack(msg.flow, ACK_DATA, wb[w].data);
          clear_wb(w);
        else
          send_ack(msg.flow, ACK_REFUSED, none);
        endif;
      elsif filled_of(msg.flow) != MISSES then
        m := filled_of(msg.flow);
        miss[m].home := msg.home;
        miss[m].pin := true;
        send_ack(msg.flow, ACK_DATA, miss[m].data);
      else
        send_ack(msg.flow, ACK_NONE, none);
      endif;
    else
      if l != LINES then line[l].home := msg.home; endif;
      if w != WRITEBACKS then wb[w].home := msg.home; endif;
      if filled_of(msg.flow) != MISSES then miss[filled_of(msg.flow)].home := msg.home; endif;
      send_ack(msg.flow, ACK_NONE, none);
    endif;

  case REPORT:
    assert FIX_REHOME "report in the old protocol";
    for n : line_t do
      if line[n].used then line[n].pin := false; endif;
    endfor;
    for n : miss_t do
      if miss[n].state = M_FILLED & (miss[n].result = FOUND | miss[n].result = CREATED) then
        miss[n].pin := false;
      endif;
    endfor;
  endswitch;
end;

-- table engine, lookups

ruleset m : miss_t do
  rule "lookup reads both buckets"
    lookup[m].state = L_WAIT & memcount + 2 <= MEMOPS
    & !reserved(candidate(miss[m].key, 0)) & !reserved(candidate(miss[m].key, 1))
  ==>
  begin
    lookup[m].state := L_READ;
    lookup[m].stale := false;
    for i : 0..1 do
      lookup[m].got[i] := false;
      undefine lookup[m].data[i];
      mem_read(candidate(miss[m].key, i), false, m);
    endfor;
  end;

  rule "stale lookup reads again"
    lookup[m].state = L_READ & lookup[m].got[0] & lookup[m].got[1] & lookup[m].stale
  ==>
  begin
    clear_lookup(m);
    lookup[m].state := L_WAIT;
  end;

  rule "lookup resolves"
    lookup[m].state = L_READ & lookup[m].got[0] & lookup[m].got[1] & !lookup[m].stale
    & chancount < CHANNEL
    & (lookup_found(m) | miss[m].kind[0] = DELETE | !lookup_free(m))
  ==>
  var f : flow_t;
      home : slot_t;
      d : record_t;
      placed : boolean;
  begin
    f := miss[m].key;
    if lookup_found(m) then
      home := lookup_home(m);
      if home < BUCKETS then
        if candidate(f, 0) = home then d := lookup[m].data[0]; else d := lookup[m].data[1]; endif;
      else
        d := store[home];
      endif;
      send_fill(m, FOUND, home, d);
    elsif miss[m].kind[0] = DELETE then
      undefine d;
      undefine home;
      send_fill(m, ABSENT, home, d);
    else
      placed := false;
      undefine home;
      for s : stash_t do
        if !placed & !store[s].valid & (disp.state = D_IDLE | disp.from != s) then
          placed := true;
          home := s;
        endif;
      endfor;
      if placed then
        newest[f] := newest[f] + 1;
        live[f] := true;
        make_record(d, f, newest[f]);
        store[home] := d;
        send_fill(m, CREATED, home, d);
      else
        undefine d;
        send_fill(m, REFUSED, home, d);
      endif;
    endif;
    clear_lookup(m);
  end;

  ruleset i : 0..1 do
    rule "lookup creates in a free way"
      lookup[m].state = L_READ & lookup[m].got[0] & lookup[m].got[1]
      & !lookup[m].stale & chancount < CHANNEL
      & miss[m].kind[0] = TOUCH & !lookup[m].data[i].valid & !lookup_found(m)
    ==>
    var f : flow_t;
        b : bucket_t;
        d : record_t;
    begin
      f := miss[m].key;
      b := candidate(f, i);
      newest[f] := newest[f] + 1;
      live[f] := true;
      make_record(d, f, newest[f]);
      through[m].pending := true;
      through[m].bucket := b;
      through[m].data := d;
      if FIX_CLAIM then mark_stale(b, m, true); endif;
      clear_lookup(m);
    end;
  end;

  rule "write-through issues"
    through[m].pending & memcount < MEMOPS & chancount < CHANNEL
  ==>
  begin
    mem_write(through[m].bucket, through[m].data);
    send_fill(m, CREATED, through[m].bucket, through[m].data);
    undefine through[m];
    through[m].pending := false;
  end;
end;

-- cro_mem completes one request; reads of a block never pass its earlier writes

ruleset i : 0..MEMOPS-1 do
  rule "cro_mem completes"
    i < memcount
    & !exists j : 0..MEMOPS-1 do j < i & memq[j].write & memq[j].bucket = memq[i].bucket endexists
  ==>
  var op : mem_op_t;
      m : miss_t;
      k : 0..1;
  begin
    op := memq[i];
    for j : 0..MEMOPS-2 do
      if j >= i then memq[j] := memq[j+1]; endif;
    endfor;
    undefine memq[MEMOPS-1];
    memcount := memcount - 1;

    if op.write then
      store[op.bucket] := op.data;
    elsif op.engine then
      assert (disp.state = D_READ | disp.state = D_ALTREAD | disp.state = D_VICTIM_READ)
             & !got[op.bucket] "engine did not expect this read";
      got[op.bucket] := true;
      seen[op.bucket] := store[op.bucket];
    else
      m := op.miss;
      assert lookup[m].state = L_READ "lookup did not expect this read";
      if candidate(miss[m].key, 0) = op.bucket then k := 0; else k := 1; endif;
      assert !lookup[m].got[k] "lookup read answered twice";
      lookup[m].got[k] := true;
      lookup[m].data[k] := store[op.bucket];
    endif;
  end;
end;

-- table engine, background re-insertion from the stash

ruleset s : stash_t do
  rule "re-insertion locks the candidate buckets"
    disp.state = D_IDLE & store[s].valid & memcount + 2 <= MEMOPS
    & !reserved(candidate(store[s].key, 0)) & !reserved(candidate(store[s].key, 1))
  ==>
  var f : flow_t;
  begin
    f := store[s].key;
    disp.state := D_READ;
    disp.from := s;
    disp.mover := f;
    for i : 0..1 do
      lock[candidate(f, i)] := true;
      mark_stale(candidate(f, i), 0, false);
      mem_read(candidate(f, i), true, 0);
    endfor;
  end;
end;

ruleset i : 0..1 do
  rule "re-insertion finds a free way"
    disp.state = D_READ & got[candidate(disp.mover, 0)] & got[candidate(disp.mover, 1)]
    & !seen[candidate(disp.mover, i)].valid & chancount < CHANNEL
  ==>
  begin
    disp.target := candidate(disp.mover, i);
    disp.depth := 0;
    send_rehome(disp.mover, disp.target);
    disp.state := D_MOVER_ACK;
  end;

  rule "re-insertion picks a victim"
    disp.state = D_READ & got[candidate(disp.mover, 0)] & got[candidate(disp.mover, 1)]
    & seen[candidate(disp.mover, 0)].valid & seen[candidate(disp.mover, 1)].valid
    & !lock[other_candidate(seen[candidate(disp.mover, i)].key, candidate(disp.mover, i))]
    & !claimed(other_candidate(seen[candidate(disp.mover, i)].key, candidate(disp.mover, i)))
    & memcount < MEMOPS
  ==>
  var v : flow_t;
  begin
    disp.target := candidate(disp.mover, i);
    v := seen[disp.target].key;
    disp.depth := 1;
    disp.vic[0] := v;
    disp.dest[0] := other_candidate(v, disp.target);
    lock[disp.dest[0]] := true;
    mark_stale(disp.dest[0], 0, false);
    mem_read(disp.dest[0], true, 0);
    disp.state := D_ALTREAD;
  end;
end;

function victim_slot(i : 0..CHAIN-1) : bucket_t;
begin
  if i = 0 then return disp.target; else return disp.dest[i-1]; endif;
end;

function last_dest() : bucket_t;
begin
  return disp.dest[disp.depth-1];
end;

-- a move that finds no record ends the chain and frees the slot the last move vacated
procedure end_chain();
var d : record_t;
begin
  if FIX_CLEAR & disp.cur + 1 < disp.depth then
    clear_record(d);
    mem_write(disp.dest[disp.cur], d);
  endif;
  send_report();
  clear_disp();
end;

procedure next_move();
begin
  if disp.cur > 0 then
    disp.cur := disp.cur - 1;
    send_rehome(disp.vic[disp.cur], disp.dest[disp.cur]);
    disp.state := D_VICTIM_ACK;
  else
    send_rehome(disp.mover, disp.target);
    disp.state := D_MOVER_ACK;
  endif;
end;

rule "chain extends"
  disp.state = D_ALTREAD & disp.depth < CHAIN & got[last_dest()] & seen[last_dest()].valid
  & !lock[other_candidate(seen[last_dest()].key, last_dest())]
  & !claimed(other_candidate(seen[last_dest()].key, last_dest()))
  & memcount < MEMOPS
==>
var b : bucket_t;
begin
  b := other_candidate(seen[last_dest()].key, last_dest());
  disp.vic[disp.depth] := seen[last_dest()].key;
  disp.dest[disp.depth] := b;
  disp.depth := disp.depth + 1;
  lock[b] := true;
  mark_stale(b, 0, false);
  mem_read(b, true, 0);
end;

rule "re-insertion gives up"
  (disp.state = D_READ & got[candidate(disp.mover, 0)] & got[candidate(disp.mover, 1)]
   & seen[candidate(disp.mover, 0)].valid & seen[candidate(disp.mover, 1)].valid)
  | (disp.state = D_ALTREAD & got[last_dest()] & seen[last_dest()].valid)
==>
begin
  clear_disp();
end;

-- moves are made from the free slot back to the mover
rule "chain reaches a free way"
  disp.state = D_ALTREAD & got[last_dest()] & !seen[last_dest()].valid & chancount < CHANNEL
==>
begin
  disp.cur := disp.depth - 1;
  send_rehome(disp.vic[disp.cur], disp.dest[disp.cur]);
  disp.state := D_VICTIM_ACK;
end;

rule "engine takes victim acknowledgement"
  disp.state = D_VICTIM_ACK & ack_full & memcount < MEMOPS & chancount < CHANNEL
==>
begin
  assert ack_flow = disp.vic[disp.cur] "acknowledgement for the wrong flow";
  if !FIX_REHOME then
    take_ack();
    mem_write(disp.dest[disp.cur], seen[victim_slot(disp.cur)]);
    next_move();
  elsif ack_kind = ACK_REFUSED then
    take_ack();
    end_chain();
  elsif ack_kind = ACK_DATA then
    mem_write(disp.dest[disp.cur], ack_data);
    take_ack();
    next_move();
  else
    take_ack();
    got[victim_slot(disp.cur)] := false;
    undefine seen[victim_slot(disp.cur)];
    mem_read(victim_slot(disp.cur), true, 0);
    disp.state := D_VICTIM_READ;
  endif;
end;

rule "victim re-read returns"
  disp.state = D_VICTIM_READ & got[victim_slot(disp.cur)]
  & memcount < MEMOPS & chancount < CHANNEL
==>
begin
  if seen[victim_slot(disp.cur)].valid then
    assert seen[victim_slot(disp.cur)].key = disp.vic[disp.cur]
           "victim slot taken by another record";
    mem_write(disp.dest[disp.cur], seen[victim_slot(disp.cur)]);
    next_move();
  else
    end_chain();
  endif;
end;

rule "engine takes mover acknowledgement"
  disp.state = D_MOVER_ACK & ack_full & memcount < MEMOPS & chancount < CHANNEL
==>
var d : record_t;
begin
  assert ack_flow = disp.mover "acknowledgement for the wrong flow";
  if FIX_REHOME & ack_kind = ACK_DATA then
    d := ack_data;
  elsif FIX_REHOME & ack_kind = ACK_REFUSED then
    clear_record(d);
  else
    d := store[disp.from];
  endif;
  take_ack();
  if d.valid then
    mem_write(disp.target, d);
    clear_record(store[disp.from]);
  elsif disp.depth > 0 then
    mem_write(disp.target, d);
  endif;
  if FIX_REHOME then send_report(); endif;
  clear_disp();
end;

-- properties

invariant "no two records share a slot"
  !slots_shared();

invariant "every live record has exactly one home"
  !homes_wrong();

invariant "memory and cache hold the newest version"
  !stale_home();

cover "lookup made stale by a claim or lock"
  exists m : miss_t do lookup[m].state = L_READ & lookup[m].stale endexists;

cover "rehome answered from a line"
  ack_full & ack_kind = ACK_DATA & line_of(ack_flow) != LINES;

cover "rehome answered from the write-back buffer"
  ack_full & ack_kind = ACK_DATA & line_of(ack_flow) = LINES & filled_of(ack_flow) = MISSES;

cover "rehome answered from a waiting fill"
  ack_full & ack_kind = ACK_DATA & filled_of(ack_flow) != MISSES;

cover "rehome refused for a deleted record"
  ack_full & ack_kind = ACK_REFUSED;

cover "victim slot read again"
  disp.state = D_VICTIM_READ;

cover "displacement moves a victim"
  disp.state = D_MOVER_ACK & disp.depth > 0;

cover "chain of two victims reaches the mover"
  disp.state = D_MOVER_ACK & disp.depth = 2;

cover "record refused after a victim moved"
  ack_full & ack_kind = ACK_REFUSED
  & ((disp.state = D_VICTIM_ACK & disp.cur + 1 < disp.depth)
     | (disp.state = D_MOVER_ACK & disp.depth > 0));

cover "dirty line pinned"
  exists l : line_t do line[l].used & line[l].pin & line[l].dirty endexists;

cover "request merged behind a miss"
  exists m : miss_t do miss[m].state != M_FREE & miss[m].count = DEPTH endexists;

cover "deleted record written back"
  exists w : wb_t do wb[w].used & !wb[w].data.valid endexists;
