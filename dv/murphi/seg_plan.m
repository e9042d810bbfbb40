const
  -- false lets a packet into its port's buffer ahead of an older datagram of that port
  FIX_ORDER : true;
  -- false puts the datagram jobs of both ports in one queue
  FIX_QUEUE : true;
  -- false makes the run stage wait for every after plan to be done, also one it has taken
  AT_ONCE : true;
  -- false lets a datagram's job reach its queue after younger plans have been made
  JOB_AT_HEAD : true;

  PLANS : 3;
  PORTS : 2;
  BUFFER : 2;

type
  plan_t : 1..PLANS;
  plan_ref_t : 0..PLANS;
  port_t : 0..PORTS-1;
  slot_t : 0..BUFFER-1;
  count_t : 0..BUFFER;
  -- a packet waits on its store stream, a datagram in its job queue and then in the loader
  stage_e : enum { P_STREAM, P_MADE, P_JOB, P_LOAD, P_BUFFER, P_TAKEN, P_RUN, P_DONE };

  plan_r : record
    port : port_t;
    stage : stage_e;
  end;

  buffer_r : record
    count : count_t;
    taken : count_t;
    entry : array [slot_t] of plan_t;
  end;

var
  created : plan_ref_t;
  plan : array [plan_t] of plan_r;
  loader : array [port_t] of plan_ref_t;
  buffer : array [port_t] of buffer_r;
  running : array [port_t] of plan_ref_t;
  header : plan_ref_t;

function done(p : plan_ref_t) : boolean;
begin
  return p = 0 | plan[p].stage = P_DONE;
end;

function stream_head(port : port_t) : plan_ref_t;
begin
  for p : plan_t do
    if p <= created & plan[p].stage = P_STREAM & plan[p].port = port then
      return p;
    endif;
  endfor;
  return 0;
end;

-- the job the loader of a port can take
function job_head(port : port_t) : plan_ref_t;
begin
  for p : plan_t do
    if p <= created & plan[p].stage = P_JOB then
      if plan[p].port = port then
        return p;
      elsif !FIX_QUEUE then
        return 0;
      endif;
    endif;
  endfor;
  return 0;
end;

-- oldest datagram of a port not yet in its buffer
function pending(port : port_t) : plan_ref_t;
begin
  if loader[port] != 0 then
    return loader[port];
  endif;
  return job_head(port);
end;

function mine(port : port_t; p : plan_t) : boolean;
begin
  return (plan[p].stage = P_TAKEN | plan[p].stage = P_RUN) & plan[p].port = port;
end;

procedure push(port : port_t; p : plan_t);
begin
  buffer[port].entry[buffer[port].count] := p;
  buffer[port].count := buffer[port].count + 1;
  plan[p].stage := P_BUFFER;
end;

procedure pop(port : port_t);
begin
  for i : slot_t do
    if i + 1 < buffer[port].count then
      buffer[port].entry[i] := buffer[port].entry[i + 1];
    endif;
  endfor;
  buffer[port].count := buffer[port].count - 1;
  buffer[port].taken := buffer[port].taken - 1;
  undefine buffer[port].entry[buffer[port].count];
end;

procedure reset();
begin
  created := 0;
  undefine plan;
  for port : port_t do
    loader[port] := 0;
    buffer[port].count := 0;
    buffer[port].taken := 0;
    undefine buffer[port].entry;
    running[port] := 0;
  endfor;
  header := 0;
end;

startstate "reset"
  reset();
end;

-- plans of the direction
ruleset port : port_t; datagram : boolean do
  rule "create a plan"
    created < PLANS
  ==>
  var p : plan_t;
  begin
    created := created + 1;
    p := created;
    plan[p].port := port;
    if !datagram then
      plan[p].stage := P_STREAM;
    elsif JOB_AT_HEAD then
      plan[p].stage := P_JOB;
    else
      plan[p].stage := P_MADE;
    endif;
  end;
end;

rule "job enters its queue"
  exists p : plan_t do p <= created & plan[p].stage = P_MADE endexists
==>
begin
  for p : plan_t do
    if p <= created & plan[p].stage = P_MADE then
      plan[p].stage := P_JOB;
      return;
    endif;
  endfor;
end;

ruleset port : port_t do
  -- store stream
  rule "packet enters the buffer"
    stream_head(port) != 0
    & buffer[port].count < BUFFER
    & !(FIX_ORDER & pending(port) != 0 & stream_head(port) > pending(port))
  ==>
  begin
    push(port, stream_head(port));
  end;

  -- datagram loader
  rule "loader takes a job"
    loader[port] = 0 & job_head(port) != 0
  ==>
  begin
    loader[port] := job_head(port);
    plan[loader[port]].stage := P_LOAD;
  end;

  -- the chain is read and the stream held between packets, so the payload goes in whole
  rule "loader hands the datagram in"
    loader[port] != 0
    & done(loader[port] - 1)
    & buffer[port].count < BUFFER
  ==>
  begin
    push(port, loader[port]);
    loader[port] := 0;
  end;

  -- the head stage takes plans in buffer order, and the run stage counts a taken plan as mine
  rule "head stage takes a plan"
    buffer[port].taken < buffer[port].count
  ==>
  begin
    plan[buffer[port].entry[buffer[port].taken]].stage := P_TAKEN;
    buffer[port].taken := buffer[port].taken + 1;
  end;

  rule "run stage starts a plan"
    running[port] = 0
    & buffer[port].taken > 0
    & (done(buffer[port].entry[0] - 1)
       | (AT_ONCE & mine(port, buffer[port].entry[0] - 1)))
  ==>
  var p : plan_t;
  begin
    p := buffer[port].entry[0];
    pop(port);
    assert header = p - 1 "the leaf header is written in creation order";
    header := p;
    running[port] := p;
    plan[p].stage := P_RUN;
  end;

  rule "plan issued"
    running[port] != 0
  ==>
  begin
    plan[running[port]].stage := P_DONE;
    undefine plan[running[port]].port;
    running[port] := 0;
  end;
end;

rule "every plan issued"
  created = PLANS & forall p : plan_t do plan[p].stage = P_DONE endforall
==>
begin
  reset();
end;

invariant "a plan is in the buffer of its own port"
  forall port : port_t do
    forall i : slot_t do
      i < buffer[port].count -> plan[buffer[port].entry[i]].port = port
    endforall
  endforall;

cover "a packet waits behind its port's datagram"
  exists port : port_t do
    stream_head(port) != 0 & pending(port) != 0 & stream_head(port) > pending(port)
    & buffer[port].count < BUFFER
  endexists;

cover "a datagram waits for a plan of the other port"
  exists port : port_t do
    loader[port] > 1 & !done(loader[port] - 1) & plan[loader[port] - 1].port != port
  endexists;

cover "a plan may start at once behind its after plan"
  exists port : port_t do
    buffer[port].taken > 0 & buffer[port].entry[0] > 1
    & !done(buffer[port].entry[0] - 1) & mine(port, buffer[port].entry[0] - 1)
  endexists;
