const
  HOSTS: 2;
  TAGS: 2;
  ENTRIES: 3;
  REQUESTS: 3;
  HOST_DATA: 1;

type
  host_t: scalarset(HOSTS);
  tag_t: scalarset(TAGS);
  entry_t: scalarset(ENTRIES);
  tag_position_t: 0..TAGS-1;
  entry_position_t: 0..ENTRIES-1;
  tag_count_t: 0..TAGS;
  entry_count_t: 0..ENTRIES;
  epoch_t: 0..1;
  value_t: 0..1;
  pass_t: 0..1;
  op_t: enum { OP_READ, OP_WRITE };
  perm_t: enum { PERM_NONE, PERM_RO, PERM_RW };

  tag_state_t: enum { TAG_IDLE, TAG_MAPPED, TAG_LISTED, TAG_ADMITTED };

  tag_r: record
    state: tag_state_t;
    op: op_t;
    perm: perm_t;
    epoch: epoch_t;
  end;

  port_r: record
    up: boolean;
    tag: array[tag_t] of tag_r;
    list: array[tag_position_t] of tag_t;
    list_len: tag_count_t;
    pending: array[epoch_t] of tag_count_t;
    notice: array[tag_t] of boolean;
  end;

  entry_state_t: enum {
    ENT_FREE,
    ENT_WAIT,
    ENT_READY,
    ENT_MEMORY,
    ENT_DATA,
    ENT_WRITTEN
  };

  entry_r: record
    state: entry_state_t;
    maint: boolean;
    host: host_t;
    tag: tag_t;
    op: op_t;
    value: value_t;
    epoch: epoch_t;
    pred: entry_t;
    tail: boolean;
    noticed: boolean;
    expect: value_t;
  end;

  response_t: enum { RESP_NONE, RESP_OKAY, RESP_ERROR };

  engine_state_t: enum { ENG_IDLE, ENG_CUTOFF, ENG_FENCE, ENG_FILL };

  engine_r: record
    state: engine_state_t;
    host: host_t;
    owner: boolean;
    old_epoch: epoch_t;
    pass: pass_t;
    fill_request: boolean;
    fill_done: response_t;
  end;

  dx_state_t: enum { DX_FREE, DX_OWNED, DX_RELEASING };

var
  port: array[host_t] of port_r;
  map: array[host_t] of perm_t;
  epoch: array[host_t] of epoch_t;
  dx_state: dx_state_t;
  owner: host_t;
  sharer: array[host_t] of boolean;

  entry: array[entry_t] of entry_r;
  occupancy: array[host_t] of array[epoch_t] of entry_count_t;
  line: value_t;

  engine: engine_r;
  down_pending: array[host_t] of boolean;
  down_behind_release: array[host_t] of boolean;

  -- reference state, never read by the design
  hold: array[host_t] of perm_t;
  latest: value_t;
  stale: boolean;
  order: array[entry_position_t] of entry_t;
  order_len: entry_count_t;

function requests_in_flight(): 0..HOSTS*TAGS;
var n: 0..HOSTS*TAGS;
begin
  n := 0;
  for h: host_t do
    for t: tag_t do
      if port[h].tag[t].state != TAG_IDLE then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function allows(perm: perm_t; op: op_t): boolean;
begin
  return perm = PERM_RW | (perm = PERM_RO & op = OP_READ);
end;

function host_busy(h: host_t): boolean;
begin
  return down_pending[h] | (engine.state != ENG_IDLE & engine.host = h);
end;

function host_entry(e: entry_t; h: host_t): boolean;
begin
  return entry[e].state != ENT_FREE & !entry[e].maint & entry[e].host = h;
end;

function done_at_memory(e: entry_t): boolean;
begin
  return entry[e].state = ENT_DATA | entry[e].state = ENT_WRITTEN;
end;

function unperformed(e: entry_t): boolean;
begin
  return entry[e].state = ENT_WAIT | entry[e].state = ENT_READY | entry[e].state = ENT_MEMORY;
end;

procedure clear_tag(h: host_t; t: tag_t);
begin
  undefine port[h].tag[t];
  port[h].tag[t].state := TAG_IDLE;
end;

procedure clear_entry(e: entry_t);
begin
  undefine entry[e];
  entry[e].state := ENT_FREE;
end;

procedure clear_list(h: host_t);
begin
  undefine port[h].list;
  port[h].list_len := 0;
end;

procedure free_entry(e: entry_t);
begin
  if !entry[e].maint then
    occupancy[entry[e].host][entry[e].epoch] := occupancy[entry[e].host][entry[e].epoch] - 1;
  end;
  clear_entry(e);
end;

-- chained entries issue once the entry ahead completes at memory
procedure wake(e: entry_t);
begin
  for f: entry_t do
    if entry[f].state = ENT_WAIT then
      if entry[f].pred = e then
        entry[f].state := ENT_READY;
        undefine entry[f].pred;
      end;
    end;
  end;
end;

-- hazard lookup against the youngest entry of the line not yet complete at memory
procedure allocate(e: entry_t);
begin
  entry[e].state := ENT_READY;
  for f: entry_t do
    if f != e & entry[f].state != ENT_FREE then
      if entry[f].tail then
        if !done_at_memory(f) then
          entry[e].state := ENT_WAIT;
          entry[e].pred := f;
        end;
        entry[f].tail := false;
      end;
    end;
  end;
  entry[e].tail := true;
  order[order_len] := e;
  order_len := order_len + 1;
end;

procedure finish_release();
var h: host_t;
begin
  h := engine.host;
  for e: entry_t do
    if host_entry(e, h) then
      assert !unperformed(e) "access still outstanding when its release completes";
    end;
  end;
  for t: tag_t do
    if port[h].tag[t].state = TAG_MAPPED then
      assert port[h].tag[t].perm = PERM_NONE "request that passed the map read is unchecked when its release completes";
    end;
    assert port[h].tag[t].state != TAG_LISTED "checked request still unadmitted when its release completes";
  end;
  hold[h] := PERM_NONE;
  down_behind_release[h] := false;
  undefine engine;
  engine.state := ENG_IDLE;
end;

startstate
begin
  for h: host_t do
    port[h].up := true;
    for t: tag_t do
      clear_tag(h, t);
      port[h].notice[t] := false;
    end;
    clear_list(h);
    for x: epoch_t do
      port[h].pending[x] := 0;
      occupancy[h][x] := 0;
    end;
    map[h] := PERM_NONE;
    epoch[h] := 0;
    sharer[h] := false;
    down_pending[h] := false;
    down_behind_release[h] := false;
    hold[h] := PERM_NONE;
  end;
  dx_state := DX_FREE;
  undefine owner;

  for e: entry_t do
    clear_entry(e);
  end;
  line := 0;

  undefine engine;
  engine.state := ENG_IDLE;

  latest := 0;
  stale := false;
  undefine order;
  order_len := 0;
end;

-- host ports

ruleset h: host_t; t: tag_t do

  -- the entry and the epoch are taken in the same read
  ruleset op: op_t do
    rule "host request reads forward map"
      port[h].up & port[h].tag[t].state = TAG_IDLE
      & requests_in_flight() < REQUESTS
    ==>
    begin
      alias r: port[h].tag[t] do
        r.state := TAG_MAPPED;
        r.op := op;
        r.perm := map[h];
        r.epoch := epoch[h];
        port[h].pending[r.epoch] := port[h].pending[r.epoch] + 1;
      end;
    end;
  end;

  rule "permission check"
    port[h].up & port[h].tag[t].state = TAG_MAPPED
  ==>
  begin
    alias r: port[h].tag[t] do
      if allows(r.perm, r.op) then
        r.state := TAG_LISTED;
        undefine r.perm;
        port[h].list[port[h].list_len] := t;
        port[h].list_len := port[h].list_len + 1;
      else
        port[h].pending[r.epoch] := port[h].pending[r.epoch] - 1;
        clear_tag(h, t);
      end;
    end;
  end;

  rule "host port takes write notice"
    port[h].notice[t]
  ==>
  var found: boolean;
  begin
    port[h].notice[t] := false;
    if !(port[h].tag[t].state = TAG_ADMITTED & port[h].tag[t].op = OP_WRITE) then
      error "write notice for a tag that is not waiting for one";
    end;
    clear_tag(h, t);
    found := false;
    for e: entry_t do
      if !found & host_entry(e, h) then
        if entry[e].tag = t & entry[e].op = OP_WRITE & !entry[e].noticed then
          found := true;
          entry[e].noticed := true;
          if entry[e].state = ENT_WRITTEN then
            free_entry(e);
          end;
        end;
      end;
    end;
  end;

end;

-- arbiter and tracker allocation

ruleset h: host_t; e: entry_t do

  rule "arbiter admits host line"
    port[h].list_len > 0 & entry[e].state = ENT_FREE
  ==>
  var t: tag_t; x: epoch_t;
  begin
    t := port[h].list[0];
    for i: tag_position_t do
      if i + 1 < port[h].list_len then
        port[h].list[i] := port[h].list[i + 1];
      end;
    end;
    port[h].list_len := port[h].list_len - 1;
    undefine port[h].list[port[h].list_len];

    alias r: port[h].tag[t] do
      assert allows(hold[h], r.op) "line admitted without the holding";
      r.state := TAG_ADMITTED;
      x := r.epoch;
      entry[e].maint := false;
      entry[e].host := h;
      entry[e].tag := t;
      entry[e].op := r.op;
      entry[e].epoch := x;
      if r.op = OP_WRITE then
        entry[e].value := HOST_DATA;
        entry[e].noticed := false;
        latest := HOST_DATA;
        stale := false;
      else
        assert !stale "read admitted ahead of the zero-fill of an earlier holder's data";
        entry[e].expect := latest;
      end;
    end;
    allocate(e);
    port[h].pending[x] := port[h].pending[x] - 1;
    occupancy[h][x] := occupancy[h][x] + 1;
  end;

end;

ruleset e: entry_t do

  rule "arbiter admits zero-fill line"
    engine.state = ENG_FILL & engine.fill_request & entry[e].state = ENT_FREE
  ==>
  begin
    engine.fill_request := false;
    entry[e].maint := true;
    entry[e].op := OP_WRITE;
    entry[e].value := 0;
    latest := 0;
    stale := false;
    allocate(e);
  end;

end;

-- memory port and DRAM controller

ruleset e: entry_t do

  -- the write notice leaves once the memory port has handed AW and W over
  rule "tracker issues write to memory"
    entry[e].state = ENT_READY & entry[e].op = OP_WRITE
  ==>
  begin
    entry[e].state := ENT_MEMORY;
    if !entry[e].maint then
      if port[entry[e].host].notice[entry[e].tag] then
        error "write notice channel already holds a notice for this tag";
      end;
      port[entry[e].host].notice[entry[e].tag] := true;
    end;
  end;

  -- only zero-fill writes are given error responses
  ruleset fail: boolean do
    rule "memory performs access and responds"
      ((entry[e].state = ENT_READY & entry[e].op = OP_READ) | entry[e].state = ENT_MEMORY)
      & (!fail | entry[e].maint)
    ==>
    begin
      assert order_len > 0 "memory access that was never admitted";
      assert order[0] = e "line accessed out of admission order";
      for i: entry_position_t do
        if i + 1 < order_len then
          order[i] := order[i + 1];
        end;
      end;
      order_len := order_len - 1;
      undefine order[order_len];

      if !entry[e].maint then
        assert allows(hold[entry[e].host], entry[e].op) "access reached the line without the holding";
      end;

      if entry[e].op = OP_READ then
        entry[e].value := line;
        entry[e].state := ENT_DATA;
        wake(e);
      else
        if !fail then
          line := entry[e].value;
        end;
        entry[e].state := ENT_WRITTEN;
        wake(e);

        -- a host write keeps its entry until the host port has taken its notice
        if entry[e].maint then
          if engine.state != ENG_FILL then
            error "zero-fill response while no release is filling";
          end;
          if engine.fill_done != RESP_NONE then
            error "zero-fill response that the engine does not expect";
          end;
          engine.fill_done := fail ? RESP_ERROR : RESP_OKAY;
          free_entry(e);
        elsif entry[e].noticed then
          free_entry(e);
        end;
      end;
    end;
  end;

  -- the entry is freed in the cycle the return path delivers the line
  rule "return path delivers read"
    entry[e].state = ENT_DATA
  ==>
  var h: host_t; t: tag_t;
  begin
    h := entry[e].host;
    t := entry[e].tag;
    if !(port[h].tag[t].state = TAG_ADMITTED & port[h].tag[t].op = OP_READ) then
      error "read data for a tag that is not waiting for it";
    end;
    if port[h].up then
      assert entry[e].value = entry[e].expect "read returned data other than the latest admitted write";
    end;
    clear_tag(h, t);
    free_entry(e);
  end;

end;

-- maintenance engine

rule "engine cuts off the host"
  engine.state = ENG_CUTOFF
==>
begin
  map[engine.host] := PERM_NONE;
  engine.old_epoch := epoch[engine.host];
  epoch[engine.host] := 1 - epoch[engine.host];
  engine.state := ENG_FENCE;
end;

rule "engine fence drains"
  engine.state = ENG_FENCE
  & port[engine.host].pending[engine.old_epoch] = 0
  & occupancy[engine.host][engine.old_epoch] = 0
==>
begin
  if engine.owner then
    engine.state := ENG_FILL;
    engine.pass := 0;
    engine.fill_request := true;
    engine.fill_done := RESP_NONE;
  else
    sharer[engine.host] := false;
    finish_release();
  end;
end;

-- an extent of one line has one zero-fill write per pass
rule "engine ends zero-fill pass"
  engine.state = ENG_FILL & engine.fill_done != RESP_NONE
==>
begin
  if engine.fill_done = RESP_OKAY then
    dx_state := DX_FREE;
    undefine owner;
    finish_release();
  elsif engine.pass = 0 then
    engine.pass := 1;
    engine.fill_done := RESP_NONE;
    engine.fill_request := true;
  else
    finish_release();
  end;
end;

-- accepted commands only, since a refused command changes nothing

ruleset h: host_t do

  rule "ADD_EXTENT"
    engine.state = ENG_IDLE & !host_busy(h) & dx_state = DX_FREE & map[h] = PERM_NONE
  ==>
  begin
    dx_state := DX_OWNED;
    owner := h;
    map[h] := PERM_RW;
    hold[h] := PERM_RW;
    stale := latest != 0;
  end;

  ruleset perm: perm_t do
    rule "SHARE_EXTENT"
      perm != PERM_NONE
      & engine.state = ENG_IDLE & !host_busy(h) & dx_state = DX_OWNED & map[h] = PERM_NONE
    ==>
    begin
      assert owner != h & !sharer[h] "share to a host that already holds the extent";
      sharer[h] := true;
      map[h] := perm;
      hold[h] := perm;
    end;
  end;

  rule "RELEASE_EXTENT"
    engine.state = ENG_IDLE & !host_busy(h) & map[h] != PERM_NONE
    & !(dx_state = DX_OWNED & owner = h & exists s: host_t do sharer[s] endexists)
  ==>
  begin
    engine.state := ENG_CUTOFF;
    engine.host := h;
    engine.owner := !sharer[h];
    engine.fill_request := false;
    if engine.owner then
      assert dx_state = DX_OWNED & owner = h "owner release of an extent the host does not own";
      dx_state := DX_RELEASING;
    end;
  end;

  -- the port stops at once and drops every line not yet admitted
  rule "HOST_DOWN"
    port[h].up & !down_pending[h]
  ==>
  begin
    port[h].up := false;
    for t: tag_t do
      if port[h].tag[t].state = TAG_MAPPED | port[h].tag[t].state = TAG_LISTED then
        port[h].pending[port[h].tag[t].epoch] := port[h].pending[port[h].tag[t].epoch] - 1;
        clear_tag(h, t);
      end;
    end;
    clear_list(h);
    down_pending[h] := true;
    down_behind_release[h] := engine.state != ENG_IDLE & engine.host = h;
  end;

  rule "host down completes"
    down_pending[h] & !down_behind_release[h]
    & !(exists e: entry_t do host_entry(e, h) endexists)
  ==>
  begin
    for t: tag_t do
      assert port[h].tag[t].state = TAG_IDLE & !port[h].notice[t]
        "host down completed with a response still in flight";
    end;
    down_pending[h] := false;
  end;

  rule "HOST_UP"
    !port[h].up & !host_busy(h)
  ==>
  begin
    port[h].up := true;
    for t: tag_t do
      clear_tag(h, t);
    end;
  end;

end;

-- checks

function unadmitted(h: host_t; x: epoch_t): tag_count_t;
var n: tag_count_t;
begin
  n := 0;
  for t: tag_t do
    if port[h].tag[t].state = TAG_MAPPED | port[h].tag[t].state = TAG_LISTED then
      if port[h].tag[t].epoch = x then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function admitted(h: host_t; x: epoch_t): entry_count_t;
var n: entry_count_t;
begin
  n := 0;
  for e: entry_t do
    if host_entry(e, h) then
      if entry[e].epoch = x then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function responses_owed(h: host_t; t: tag_t): 0..ENTRIES+1;
var n: 0..ENTRIES+1;
begin
  n := 0;
  for e: entry_t do
    if host_entry(e, h) then
      if entry[e].tag = t then
        if entry[e].op = OP_READ then
          n := n + 1;
        elsif !entry[e].noticed & (entry[e].state = ENT_WAIT | entry[e].state = ENT_READY) then
          n := n + 1;
        end;
      end;
    end;
  end;
  if port[h].notice[t] then
    n := n + 1;
  end;
  return n;
end;

invariant "line counts match the lines in flight"
  forall h: host_t do forall x: epoch_t do
    port[h].pending[x] = unadmitted(h, x) & occupancy[h][x] = admitted(h, x)
  endforall endforall;

invariant "every admitted line owes exactly one response"
  forall h: host_t do forall t: tag_t do
    port[h].tag[t].state = TAG_ADMITTED
      ? responses_owed(h, t) = 1
      : responses_owed(h, t) = 0
  endforall endforall;

function issuing(e: entry_t): boolean;
begin
  return entry[e].state = ENT_READY | entry[e].state = ENT_MEMORY;
end;

invariant "at most one access to the line at memory"
  forall e: entry_t do forall f: entry_t do
    (e != f & issuing(e)) -> !issuing(f)
  endforall endforall;

invariant "a free extent holds zeros"
  dx_state = DX_FREE -> line = 0;

cover "read of one host and write of the other in the tracker together"
  exists e: entry_t do exists f: entry_t do
    entry[e].state != ENT_FREE & entry[f].state != ENT_FREE
    & !entry[e].maint & !entry[f].maint
    & entry[e].op = OP_READ & entry[f].op = OP_WRITE & entry[e].host != entry[f].host
  endexists endexists;

cover "request read the entry before the cut-off and is unchecked while the fence waits"
  engine.state = ENG_FENCE
  & exists t: tag_t do
      port[engine.host].tag[t].state = TAG_MAPPED
      & port[engine.host].tag[t].perm != PERM_NONE
    endexists;

cover "write response arrives before the write notice is taken"
  exists e: entry_t do entry[e].state = ENT_WRITTEN endexists;

cover "host down while its release is pending"
  exists h: host_t do down_pending[h] & down_behind_release[h] endexists;

cover "zero-fill pass run again after an error response"
  engine.state = ENG_FILL & engine.pass = 1;

cover "extent kept releasing after a second zero-fill error"
  engine.state = ENG_IDLE & dx_state = DX_RELEASING;

liveness "every operation completes"
  engine.state = ENG_IDLE
  & forall h: host_t do
      !down_pending[h]
      & forall t: tag_t do port[h].tag[t].state = TAG_IDLE & !port[h].notice[t] endforall
    endforall
  & forall e: entry_t do entry[e].state = ENT_FREE endforall;
