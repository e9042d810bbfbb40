const
  -- false opens the hazard window at the data read
  FIX_WINDOW : true;

  FLOWS : 3;
  WAYS : 2;
  REQUESTS : 2;
  QUEUE : 2;
  DEPTH : 2;
  MAXVER : 4;

type
  flow_t : 0..FLOWS-1;
  way_t : 0..WAYS-1;
  seq_t : 0..REQUESTS-1;
  version_t : 0..MAXVER;

  request_t : record
    valid : boolean;
    flow : flow_t;
    seq : seq_t;
    owner : boolean;
    replay : boolean;
    version : version_t;
  end;

  hazard_t : record
    inflight : boolean;
    pending : boolean;
    count : 0..QUEUE;
    queue : array[0..QUEUE-1] of request_t;
  end;

  miss_state_t : enum { M_FREE, M_FETCH, M_FILLED };

  miss_entry_t : record
    state : miss_state_t;
    count : 0..DEPTH;
    queue : array[0..DEPTH-1] of request_t;
    out : boolean;
  end;

  line_entry_t : record
    used : boolean;
    flow : flow_t;
    version : version_t;
  end;

var
  -- stage registers
  hash : request_t;
  haz : request_t;
  tag : request_t;
  data : request_t;
  tcp : request_t;
  wb : request_t;

  hazard : array[flow_t] of hazard_t;
  miss : array[flow_t] of miss_entry_t;
  line : array[way_t] of line_entry_t;
  dram : array[flow_t] of version_t;

  issued : array[flow_t] of 0..REQUESTS;
  done : array[flow_t] of 0..REQUESTS;

procedure clear_request(var r : request_t);
begin
  undefine r;
  r.valid := false;
end;

procedure clear_miss(f : flow_t);
begin
  undefine miss[f];
  miss[f].state := M_FREE;
  miss[f].count := 0;
  miss[f].out := false;
end;

function line_of(f : flow_t) : 0..WAYS;
begin
  for w : way_t do
    if line[w].used then
      if line[w].flow = f then return w; endif;
    endif;
  endfor;
  return WAYS;
end;

function at(r : request_t; f : flow_t) : boolean;
begin
  if r.valid then return r.flow = f; endif;
  return false;
end;

-- a line may be replaced unless a request past the tag check or a miss entry still needs it
function replaceable(w : way_t; f : flow_t) : boolean;
var g : flow_t;
begin
  if !line[w].used then return true; endif;
  g := line[w].flow;
  return g != f & miss[g].state = M_FREE
       & !at(tag, g) & !at(data, g) & !at(tcp, g) & !at(wb, g);
end;

-- flow whose parked or merged request the arbiter takes next, FLOWS if none
function owner_source() : 0..FLOWS;
begin
  for f : flow_t do
    if !hazard[f].inflight & !hazard[f].pending then
      if miss[f].state = M_FILLED & miss[f].count > 0 & !miss[f].out then return f; endif;
      if hazard[f].count > 0 then return f; endif;
    endif;
  endfor;
  return FLOWS;
end;

procedure init();
begin
  clear_request(hash);
  clear_request(haz);
  clear_request(tag);
  clear_request(data);
  clear_request(tcp);
  clear_request(wb);
  for f : flow_t do
    undefine hazard[f];
    hazard[f].inflight := false;
    hazard[f].pending := false;
    hazard[f].count := 0;
    clear_miss(f);
    dram[f] := 0;
    issued[f] := 0;
    done[f] := 0;
  endfor;
  for w : way_t do
    undefine line[w];
    line[w].used := false;
  endfor;
end;

function all_done() : boolean;
begin
  return forall f : flow_t do
    done[f] = REQUESTS & miss[f].state = M_FREE & hazard[f].count = 0
  endforall;
end;

startstate "reset"
begin
  init();
end;

rule "all requests done" all_done() ==>
begin
  init();
end;

-- one clock: arrival is the ingress request offered (FLOWS for none), fill the miss entry
-- whose record returns (FLOWS for none) and way the line it replaces
ruleset arrival : 0..FLOWS; fill : 0..FLOWS; way : way_t do
  rule "clock"
    (arrival = FLOWS | (issued[arrival] < REQUESTS & owner_source() = FLOWS))
    & (fill = FLOWS | (miss[fill].state = M_FETCH & replaceable(way, fill)))
    & (fill != FLOWS | way = 0)
  ==>
  var read : request_t;
      old_inflight : array[flow_t] of boolean;
      old_pending : array[flow_t] of boolean;
      old_queued : array[flow_t] of boolean;
      next : request_t;
      f : flow_t;
      w : 0..WAYS;
      src : 0..FLOWS;
  begin
    for g : flow_t do
      old_inflight[g] := hazard[g].inflight;
      old_pending[g] := hazard[g].pending;
      old_queued[g] := hazard[g].count > 0;
    endfor;

    -- data read, before this cycle's write
    read := data;
    if read.valid then
      w := line_of(read.flow);
      assert w != WAYS "hit lost its line";
      read.version := line[w].version;
    endif;

    -- record write-back
    if wb.valid then
      f := wb.flow;
      assert wb.seq = done[f] "requests of one flow complete in arrival order";
      assert wb.version = done[f] "every request reads the newest record";
      w := line_of(f);
      assert w != WAYS "write-back lost its line";
      line[w].version := wb.version + 1;
      done[f] := done[f] + 1;
      hazard[f].inflight := false;
    endif;

    wb := tcp;
    tcp := read;

    -- tag check
    clear_request(data);
    if tag.valid then
      f := tag.flow;
      if tag.replay then
        assert line_of(f) != WAYS "replayed request lost its line";
        miss[f].out := false;
        if miss[f].count = 0 then clear_miss(f); endif;
        data := tag;
        if !FIX_WINDOW then hazard[f].inflight := true; endif;
      elsif miss[f].state != M_FREE then
        assert miss[f].count < DEPTH "miss entry overflow";
        miss[f].queue[miss[f].count] := tag;
        miss[f].queue[miss[f].count].owner := true;
        miss[f].queue[miss[f].count].replay := true;
        miss[f].count := miss[f].count + 1;
        hazard[f].inflight := false;
      elsif line_of(f) != WAYS then
        data := tag;
        if !FIX_WINDOW then hazard[f].inflight := true; endif;
      else
        miss[f].state := M_FETCH;
        miss[f].count := 1;
        miss[f].queue[0] := tag;
        miss[f].queue[0].owner := true;
        miss[f].queue[0].replay := true;
        hazard[f].inflight := false;
      endif;
    endif;

    -- hazard check
    clear_request(tag);
    if haz.valid then
      f := haz.flow;
      if haz.owner then hazard[f].pending := false; endif;
      if old_inflight[f] | (!haz.owner & (old_pending[f] | old_queued[f])) then
        assert hazard[f].count < QUEUE "parking queue overflow";
        if haz.owner then
          for i := QUEUE-1 to 1 by -1 do
            if i <= hazard[f].count then hazard[f].queue[i] := hazard[f].queue[i-1]; endif;
          endfor;
          hazard[f].queue[0] := haz;
        else
          hazard[f].queue[hazard[f].count] := haz;
          hazard[f].queue[hazard[f].count].owner := true;
        endif;
        hazard[f].count := hazard[f].count + 1;
      else
        tag := haz;
        if FIX_WINDOW then hazard[f].inflight := true; endif;
      endif;
    endif;

    haz := hash;

    -- arbiter: merged replays, then parked requests, then ingress
    clear_request(hash);
    src := FLOWS;
    for g : flow_t do
      if src = FLOWS & !old_inflight[g] & !old_pending[g] then
        if miss[g].state = M_FILLED & miss[g].count > 0 & !miss[g].out then
          src := g;
          hash := miss[g].queue[0];
          for i : 0..DEPTH-2 do
            if i + 1 < miss[g].count then
              miss[g].queue[i] := miss[g].queue[i+1];
            else
              undefine miss[g].queue[i];
            endif;
          endfor;
          undefine miss[g].queue[DEPTH-1];
          miss[g].count := miss[g].count - 1;
          miss[g].out := true;
          hazard[g].pending := true;
        elsif old_queued[g] then
          src := g;
          hash := hazard[g].queue[0];
          for i : 0..QUEUE-2 do
            if i + 1 < hazard[g].count then
              hazard[g].queue[i] := hazard[g].queue[i+1];
            else
              undefine hazard[g].queue[i];
            endif;
          endfor;
          undefine hazard[g].queue[QUEUE-1];
          hazard[g].count := hazard[g].count - 1;
          hazard[g].pending := true;
        endif;
      endif;
    endfor;
    if src = FLOWS & arrival != FLOWS then
      hash.valid := true;
      hash.flow := arrival;
      hash.seq := issued[arrival];
      hash.owner := false;
      hash.replay := false;
      undefine hash.version;
      issued[arrival] := issued[arrival] + 1;
    endif;

    -- fill from the table engine
    if fill != FLOWS then
      if line[way].used then
        dram[line[way].flow] := line[way].version;
      endif;
      line[way].used := true;
      line[way].flow := fill;
      line[way].version := dram[fill];
      miss[fill].state := M_FILLED;
    endif;
  end;
end;

liveness "every request completes"
  forall f : flow_t do done[f] = REQUESTS endforall;

cover "parked request re-presented"
  haz.valid & haz.owner & !haz.replay;

cover "merged request replayed with more behind it"
  exists f : flow_t do miss[f].state = M_FILLED & miss[f].count > 0 & hazard[f].inflight endexists;

cover "other flow passes a parked one"
  exists f : flow_t do hazard[f].count > 0 & wb.valid & wb.flow != f endexists;
