const
  HOSTS: 2;
  ENTRIES: 3;

  -- host 0 releases the extent, as its owner before host 1 is given it, or
  -- as a sharer while host 1 owns it
  RELEASER: 0;
  OTHER: 1;

  -- a third request of host 0 takes the run past its five-minute limit, so
  -- each host stops at the two that make its own requests collide
  RELEASER_REQUESTS: 2;
  OTHER_REQUESTS: 2;

type
  host_t: 0..HOSTS-1;
  entry_t: 0..ENTRIES-1;
  position_t: 0..RELEASER_REQUESTS-1;
  count_t: 0..RELEASER_REQUESTS;
  entry_count_t: 0..ENTRIES;
  epoch_t: 0..1;
  value_t: 0..HOSTS;
  op_t: enum { OP_READ, OP_WRITE };
  perm_t: enum { PERM_NONE, PERM_RO, PERM_RW };
  input_t: enum { IN_NONE, IN_READ, IN_WRITE };
  command_t: enum { CMD_NONE, CMD_RELEASE, CMD_ADD };

  request_r: record
    valid: boolean;
    op: op_t;
    perm: perm_t;
    epoch: epoch_t;
  end;

  host_r: record
    map_read: request_r;
    check: request_r;
    link: request_r;
    list: array[position_t] of request_r;
    list_len: count_t;
    issued: count_t;
    pending: array[epoch_t] of count_t;
    occupancy: array[epoch_t] of entry_count_t;
    map: perm_t;
    epoch: epoch_t;
  end;

  phase_t: enum {
    PH_FREE,
    PH_WAIT,
    PH_GRANT,
    PH_PULL1,
    PH_PULL2,
    PH_ISSUE,
    PH_MEMORY,
    PH_RBUF,
    PH_XBAR
  };

  entry_r: record
    phase: phase_t;
    maint: boolean;
    host: host_t;
    op: op_t;
    epoch: epoch_t;
    pred: entry_t;
    tail: boolean;
    value: value_t;
    expect: value_t;
  end;

  dram_r: record
    busy: boolean;
    entry: entry_t;
    line: value_t;
  end;

  engine_phase_t: enum { ENG_IDLE, ENG_CUTOFF, ENG_FENCE, ENG_FILL };

  engine_r: record
    phase: engine_phase_t;
    old_epoch: epoch_t;
    fill_request: boolean;
    released: boolean;
    pending_seen: array[epoch_t] of count_t;
  end;

  dx_state_t: enum { DX_OWNED, DX_RELEASING, DX_FREE };

  -- reference state, never read by the design
  ghost_r: record
    hold: array[host_t] of perm_t;
    latest: value_t;
    stale: boolean;
    order: array[entry_t] of entry_t;
    order_len: entry_count_t;
  end;

  state_r: record
    shared: boolean;
    host: array[host_t] of host_r;
    entry: array[entry_t] of entry_r;
    dram: dram_r;
    engine: engine_r;
    dx: dx_state_t;
    ghost: ghost_r;
  end;

var
  st: state_r;

function allows(perm: perm_t; op: op_t): boolean;
begin
  return perm = PERM_RW | (perm = PERM_RO & op = OP_READ);
end;

function budget(h: host_t): count_t;
begin
  return h = RELEASER ? RELEASER_REQUESTS : OTHER_REQUESTS;
end;

-- the update port takes the lookup cycle of the host whose entry it writes
function map_port_busy(h: host_t; cmd: command_t): boolean;
begin
  return (h = RELEASER & st.engine.phase = ENG_CUTOFF) | (h = OTHER & cmd = CMD_ADD);
end;

function link_moves(h: host_t; stall: boolean): boolean;
begin
  return st.host[h].link.valid & !(h = RELEASER & stall);
end;

function check_moves(h: host_t; stall: boolean): boolean;
begin
  return st.host[h].check.valid & (!st.host[h].link.valid | link_moves(h, stall));
end;

function map_read_moves(h: host_t; stall: boolean; cmd: command_t): boolean;
begin
  return st.host[h].map_read.valid
    & (!st.host[h].check.valid | check_moves(h, stall))
    & !map_port_busy(h, cmd);
end;

function can_inject(h: host_t; stall: boolean; cmd: command_t): boolean;
begin
  return st.host[h].issued < budget(h)
    & (!st.host[h].map_read.valid | map_read_moves(h, stall, cmd));
end;

function has_free_entry(): boolean;
begin
  return exists e: entry_t do st.entry[e].phase = PH_FREE endexists;
end;

function presenting(): boolean;
begin
  return exists e: entry_t do st.entry[e].phase = PH_ISSUE endexists;
end;

function fill_waiting(): boolean;
begin
  return st.engine.phase = ENG_FILL & st.engine.fill_request;
end;

-- the old-epoch head of a fencing host ranks just behind maintenance
function fence_head(): boolean;
begin
  return st.engine.phase = ENG_FENCE
    & st.host[RELEASER].list_len > 0
    & st.host[RELEASER].list[0].epoch = st.engine.old_epoch;
end;

function hosts_contend(): boolean;
begin
  return has_free_entry() & !fill_waiting() & !fence_head()
    & st.host[0].list_len > 0 & st.host[1].list_len > 0;
end;

function unperformed(e: entry_t): boolean;
begin
  return st.entry[e].phase = PH_WAIT | st.entry[e].phase = PH_GRANT
    | st.entry[e].phase = PH_PULL1 | st.entry[e].phase = PH_PULL2
    | st.entry[e].phase = PH_ISSUE;
end;

procedure clear_request(var r: request_r);
begin
  undefine r;
  r.valid := false;
end;

procedure clear_entry(e: entry_t);
begin
  undefine st.entry[e];
  st.entry[e].phase := PH_FREE;
end;

procedure free_entry(e: entry_t);
begin
  if !st.entry[e].maint then
    alias h: st.host[st.entry[e].host] do
      h.occupancy[st.entry[e].epoch] := h.occupancy[st.entry[e].epoch] - 1;
    end;
  end;
  clear_entry(e);
end;

function start_phase(op: op_t): phase_t;
begin
  return op = OP_WRITE ? PH_GRANT : PH_ISSUE;
end;

procedure check_release_complete();
begin
  alias h: st.host[RELEASER] do
    assert !(h.check.valid & h.check.perm != PERM_NONE) "request that read the entry is unchecked when its release completes";
    assert !h.link.valid & h.list_len = 0 "checked request still unadmitted when its release completes";
  end;
  for e: entry_t do
    if st.entry[e].phase != PH_FREE then
      if !st.entry[e].maint & st.entry[e].host = RELEASER then
        assert !unperformed(e) "access still outstanding when its release completes";
      end;
    end;
  end;
end;

ruleset shared: boolean do
startstate
begin
  undefine st;
  st.shared := shared;
  for h: host_t do
    alias p: st.host[h] do
      clear_request(p.map_read);
      clear_request(p.check);
      clear_request(p.link);
      p.list_len := 0;
      p.issued := 0;
      for x: epoch_t do
        p.pending[x] := 0;
        p.occupancy[x] := 0;
      end;
      p.epoch := 0;
      if h = RELEASER then
        p.map := shared ? PERM_RO : PERM_RW;
      else
        p.map := shared ? PERM_RW : PERM_NONE;
      end;
      st.ghost.hold[h] := p.map;
    end;
  end;
  for e: entry_t do
    clear_entry(e);
  end;
  st.dram.busy := false;
  st.dram.line := 0;
  st.engine.phase := ENG_IDLE;
  st.engine.released := false;
  for x: epoch_t do
    st.engine.pending_seen[x] := 0;
  end;
  st.dx := DX_OWNED;
  st.ghost.latest := 0;
  st.ghost.stale := false;
  st.ghost.order_len := 0;
end;
end;

ruleset in0: input_t; in1: input_t; stall: boolean; ready: boolean; respond: boolean;
        cmd: command_t; pick: host_t do

  rule "cycle"
    (stall -> st.host[RELEASER].link.valid)
    & (ready -> presenting())
    & (respond -> st.dram.busy)
    & (cmd = CMD_RELEASE -> (st.engine.phase = ENG_IDLE & !st.engine.released))
    & (cmd = CMD_ADD -> (st.engine.phase = ENG_IDLE & st.dx = DX_FREE & st.host[OTHER].map = PERM_NONE))
    & (in0 != IN_NONE -> can_inject(0, stall, cmd))
    & (in1 != IN_NONE -> can_inject(1, stall, cmd))
    & (pick = 1 -> hosts_contend())
  ==>
  var
    cur: state_r;
    done: boolean;
    done_entry: entry_t;
    grant: boolean;
    grant_maint: boolean;
    grant_host: host_t;
    e: entry_t;
    waits: boolean;
    pred: entry_t;
    r: request_r;
  begin
    cur := st;

    -- memory response this cycle
    done := respond;
    if done then
      done_entry := cur.dram.entry;
    end;

    -- arbiter
    grant := false;
    grant_maint := false;
    if has_free_entry() then
      if fill_waiting() then
        grant := true;
        grant_maint := true;
      elsif fence_head() then
        grant := true;
        grant_host := RELEASER;
      elsif cur.host[0].list_len > 0 & cur.host[1].list_len > 0 then
        grant := true;
        grant_host := pick;
      elsif cur.host[0].list_len > 0 then
        grant := true;
        grant_host := 0;
      elsif cur.host[1].list_len > 0 then
        grant := true;
        grant_host := 1;
      end;
    end;

    -- hazard lookup against the youngest entry of the line. an entry whose
    -- response arrives in this cycle is no longer a hazard, because its wake
    -- goes by before the new entry exists
    waits := false;
    if grant then
      for i: entry_t do
        if cur.entry[ENTRIES - 1 - i].phase = PH_FREE then
          e := ENTRIES - 1 - i;
        end;
      end;
      for i: entry_t do
        if cur.entry[i].phase != PH_FREE then
          if cur.entry[i].tail then
            if unperformed(i) | (cur.entry[i].phase = PH_MEMORY & !(done & done_entry = i)) then
              waits := true;
              pred := i;
            end;
          end;
        end;
      end;
    end;

    -- tracker entries and memory port
    for i: entry_t do
      alias n: st.entry[i] do
        switch cur.entry[i].phase
        case PH_WAIT:
          if done & cur.entry[i].pred = done_entry then
            n.phase := start_phase(n.op);
            undefine n.pred;
          end;
        case PH_GRANT:
          n.phase := PH_PULL1;
        case PH_PULL1:
          n.phase := PH_PULL2;
        case PH_PULL2:
          n.phase := PH_ISSUE;
        case PH_ISSUE:
          if ready then
            assert !cur.dram.busy "second access to the line handed to memory";
            assert cur.ghost.order_len > 0 "memory access that was never admitted";
            assert cur.ghost.order[0] = i "line accessed out of admission order";
            if !n.maint then
              assert allows(cur.ghost.hold[n.host], n.op) "access reached the line without the holding";
            end;
            for j: entry_t do
              if j + 1 < st.ghost.order_len then
                st.ghost.order[j] := st.ghost.order[j + 1];
              end;
            end;
            st.ghost.order_len := st.ghost.order_len - 1;
            undefine st.ghost.order[st.ghost.order_len];
            st.dram.busy := true;
            st.dram.entry := i;
            n.phase := PH_MEMORY;
          end;
        case PH_MEMORY:
          if done & done_entry = i then
            st.dram.busy := false;
            undefine st.dram.entry;
            if n.op = OP_READ then
              n.value := cur.dram.line;
              n.phase := PH_RBUF;
            else
              st.dram.line := n.value;
              if n.maint then
                assert cur.engine.phase = ENG_FILL "zero-fill response while no release is filling";
              end;
              free_entry(i);
            end;
          end;
        case PH_RBUF:
          n.phase := PH_XBAR;
        case PH_XBAR:
          assert n.value = n.expect "read returned data other than the latest admitted write";
          free_entry(i);
        else
        end;
      end;
    end;

    -- tracker allocation
    if grant then
      for i: entry_t do
        if i != e & st.entry[i].phase != PH_FREE then
          st.entry[i].tail := false;
        end;
      end;
      alias n: st.entry[e] do
        n.tail := true;
        if grant_maint then
          st.engine.fill_request := false;
          n.maint := true;
          n.op := OP_WRITE;
          n.value := 0;
          st.ghost.latest := 0;
          st.ghost.stale := false;
        else
          alias p: st.host[grant_host] do
            r := cur.host[grant_host].list[0];
            for j: position_t do
              if j + 1 < p.list_len then
                p.list[j] := p.list[j + 1];
              end;
            end;
            p.list_len := p.list_len - 1;
            undefine p.list[p.list_len];
            p.pending[r.epoch] := p.pending[r.epoch] - 1;
            p.occupancy[r.epoch] := p.occupancy[r.epoch] + 1;
          end;
          assert allows(cur.ghost.hold[grant_host], r.op) "line admitted without the holding";
          n.maint := false;
          n.host := grant_host;
          n.op := r.op;
          n.epoch := r.epoch;
          if r.op = OP_WRITE then
            n.value := grant_host + 1;
            st.ghost.latest := grant_host + 1;
            st.ghost.stale := false;
          else
            assert !cur.ghost.stale "read admitted ahead of the zero-fill of an earlier holder's data";
            n.expect := cur.ghost.latest;
          end;
        end;
        if waits then
          n.phase := PH_WAIT;
          n.pred := pred;
        else
          n.phase := start_phase(n.op);
        end;
      end;
      st.ghost.order[st.ghost.order_len] := e;
      st.ghost.order_len := st.ghost.order_len + 1;
    end;

    -- host pipelines: map read, permission check, link
    for h: host_t do
      alias p: st.host[h] do
        alias c: cur.host[h] do
          if c.link.valid & !(h = RELEASER & stall) then
            p.list[p.list_len] := c.link;
            undefine p.list[p.list_len].perm;
            p.list_len := p.list_len + 1;
            clear_request(p.link);
          end;

          if c.check.valid & !p.link.valid then
            if allows(c.check.perm, c.check.op) then
              p.link := c.check;
            else
              p.pending[c.check.epoch] := p.pending[c.check.epoch] - 1;
            end;
            clear_request(p.check);
          end;

          -- the epoch is taken in the cycle of the read, with the entry
          if c.map_read.valid & !p.check.valid & !map_port_busy(h, cmd) then
            p.check := c.map_read;
            p.check.perm := c.map;
            p.check.epoch := c.epoch;
            p.pending[c.epoch] := p.pending[c.epoch] + 1;
            clear_request(p.map_read);
          end;
        end;
      end;
    end;

    if in0 != IN_NONE then
      st.host[0].map_read.valid := true;
      st.host[0].map_read.op := in0 = IN_READ ? OP_READ : OP_WRITE;
      st.host[0].issued := st.host[0].issued + 1;
    end;
    if in1 != IN_NONE then
      st.host[1].map_read.valid := true;
      st.host[1].map_read.op := in1 = IN_READ ? OP_READ : OP_WRITE;
      st.host[1].issued := st.host[1].issued + 1;
    end;

    -- maintenance engine and commands, the engine sees the host's counts a cycle late
    for x: epoch_t do
      st.engine.pending_seen[x] := cur.host[RELEASER].pending[x];
    end;
    switch cur.engine.phase
    case ENG_CUTOFF:
      st.host[RELEASER].map := PERM_NONE;
      st.engine.old_epoch := cur.host[RELEASER].epoch;
      st.host[RELEASER].epoch := 1 - cur.host[RELEASER].epoch;
      st.engine.phase := ENG_FENCE;
    case ENG_FENCE:
      if cur.engine.pending_seen[cur.engine.old_epoch] = 0
         & cur.host[RELEASER].occupancy[cur.engine.old_epoch] = 0 then
        if cur.shared then
          check_release_complete();
          st.ghost.hold[RELEASER] := PERM_NONE;
          st.engine.phase := ENG_IDLE;
          undefine st.engine.old_epoch;
        else
          st.engine.phase := ENG_FILL;
          st.engine.fill_request := true;
        end;
      end;
    case ENG_FILL:
      if done then
        if cur.entry[done_entry].maint then
          check_release_complete();
          st.dx := DX_FREE;
          st.ghost.hold[RELEASER] := PERM_NONE;
          st.engine.phase := ENG_IDLE;
          undefine st.engine.old_epoch;
          undefine st.engine.fill_request;
        end;
      end;
    else
    end;

    switch cmd
    case CMD_RELEASE:
      st.engine.phase := ENG_CUTOFF;
      st.engine.released := true;
      if !cur.shared then
        st.dx := DX_RELEASING;
      end;
    case CMD_ADD:
      st.dx := DX_OWNED;
      st.host[OTHER].map := PERM_RW;
      st.ghost.hold[OTHER] := PERM_RW;
      st.ghost.stale := cur.ghost.latest != 0;
    else
    end;
  end;

end;

-- checks

function unadmitted(h: host_t; x: epoch_t): count_t;
var n: count_t;
begin
  n := 0;
  alias p: st.host[h] do
    if p.check.valid then
      if p.check.epoch = x then
        n := n + 1;
      end;
    end;
    if p.link.valid then
      if p.link.epoch = x then
        n := n + 1;
      end;
    end;
    for i: position_t do
      if i < p.list_len then
        if p.list[i].epoch = x then
          n := n + 1;
        end;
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
    if st.entry[e].phase != PH_FREE then
      if !st.entry[e].maint & st.entry[e].host = h & st.entry[e].epoch = x then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function at_memory(e: entry_t): boolean;
begin
  return st.entry[e].phase = PH_ISSUE | st.entry[e].phase = PH_MEMORY;
end;

invariant "line counts match the lines in flight"
  forall h: host_t do forall x: epoch_t do
    st.host[h].pending[x] = unadmitted(h, x) & st.host[h].occupancy[x] = admitted(h, x)
  endforall endforall;

invariant "at most one access to the line at memory"
  forall e: entry_t do forall f: entry_t do
    (e != f & at_memory(e)) -> !at_memory(f)
  endforall endforall;

invariant "a free extent holds zeros"
  st.dx = DX_FREE -> st.dram.line = 0;

cover "request read the entry before the cut-off and waits unchecked while the fence samples"
  st.engine.phase = ENG_FENCE
  & st.host[RELEASER].check.valid
  & st.host[RELEASER].check.perm != PERM_NONE
  & st.host[RELEASER].check.epoch = st.engine.old_epoch
  & st.host[RELEASER].link.valid;

cover "line chained behind an entry of the same line"
  exists e: entry_t do st.entry[e].phase = PH_WAIT endexists;

cover "sharer read and owner write in the tracker together"
  exists e: entry_t do exists f: entry_t do
    st.entry[e].phase != PH_FREE & st.entry[f].phase != PH_FREE
    & !st.entry[e].maint & !st.entry[f].maint
    & st.entry[e].host = RELEASER & st.entry[e].op = OP_READ
    & st.entry[f].host = OTHER & st.entry[f].op = OP_WRITE
  endexists endexists & st.shared;

cover "next holder reads the extent after its release"
  !st.shared
  & exists e: entry_t do
      st.entry[e].phase = PH_XBAR & !st.entry[e].maint & st.entry[e].host = OTHER & st.entry[e].op = OP_READ
    endexists;

liveness "every operation completes"
  st.engine.phase = ENG_IDLE
  & forall h: host_t do
      !st.host[h].map_read.valid & !st.host[h].check.valid & !st.host[h].link.valid
      & st.host[h].list_len = 0
    endforall
  & forall e: entry_t do st.entry[e].phase = PH_FREE endforall;
