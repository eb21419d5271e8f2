const
  NumPorts: 1;
  NumClients: 2;
  NumIds: 3;
  NumSlots: 4;
  MaxLen: 1;
  Quota: 2;
  Reserve: 1;
  Cap: 2;
  SharedSlots: NumSlots - NumClients * Reserve;
  OrderDepth: 3;

  -- two numbers tell apart the bursts of a client, which holds at most Cap slots
  SeqMax: 2;

type
  port_t: scalarset(NumPorts);
  client_t: scalarset(NumClients);
  id_t: scalarset(NumIds);
  slot_t: scalarset(NumSlots);
  len_t: 0..MaxLen;
  count_t: 0..MaxLen+1;
  seq_t: 0..SeqMax-1;
  position_t: 0..OrderDepth-1;
  fill_t: 0..OrderDepth;
  id_used_t: 0..Quota;
  slot_used_t: 0..Cap;
  shared_t: 0..SharedSlots;

  -- a landing id is free in the id table, but its client's count drops one step later
  id_state_t: enum { IdFree, IdBusy, IdLanding };

  tag_t: record
    client: client_t;
    seq: seq_t;
    beat: len_t;
  end;

  id_entry_t: record
    state: id_state_t;
    discard: boolean;
    owner: client_t;
    len: len_t;
    count: count_t;
    slot: slot_t;
  end;

  slot_entry_t: record
    busy: boolean;
    done: boolean;
    owner: client_t;
    len: len_t;
    rob: array [len_t] of tag_t;
  end;

  -- a burst the memory still owes
  mem_entry_t: record
    live: boolean;
    client: client_t;
    seq: seq_t;
    len: len_t;
    sent: count_t;
  end;

  order_t: record
    port: port_t;
    slot: slot_t;
    len: len_t;
  end;

  client_state_t: record
    head_valid: boolean;
    head_port: port_t;
    head_len: len_t;
    issue_seq: seq_t;
    deliver_seq: seq_t;
    fifo: array [position_t] of order_t;
    fill: fill_t;
    beat: len_t;
    id_used: array [port_t] of id_used_t;
    slot_used: array [port_t] of slot_used_t;
  end;

var
  ids: array [port_t] of array [id_t] of id_entry_t;
  slots: array [port_t] of array [slot_t] of slot_entry_t;
  shared_used: array [port_t] of shared_t;
  mem: array [port_t] of array [id_t] of mem_entry_t;
  cl: array [client_t] of client_state_t;
  kill: boolean;
  kill_enabled: boolean;

procedure free_id(p: port_t; i: id_t);
begin
  ids[p][i].state := IdFree;
  ids[p][i].discard := false;
  undefine ids[p][i].owner;
  undefine ids[p][i].len;
  undefine ids[p][i].count;
  undefine ids[p][i].slot;
end;

procedure free_slot(p: port_t; s: slot_t);
begin
  slots[p][s].busy := false;
  slots[p][s].done := false;
  undefine slots[p][s].owner;
  undefine slots[p][s].len;
  undefine slots[p][s].rob;
end;

procedure clear_mem(p: port_t; i: id_t);
begin
  mem[p][i].live := false;
  undefine mem[p][i].client;
  undefine mem[p][i].seq;
  undefine mem[p][i].len;
  undefine mem[p][i].sent;
end;

procedure clear_client(c: client_t);
begin
  cl[c].head_valid := false;
  undefine cl[c].head_port;
  undefine cl[c].head_len;
  cl[c].issue_seq := 0;
  cl[c].deliver_seq := 0;
  undefine cl[c].fifo;
  cl[c].fill := 0;
  cl[c].beat := 0;
  for p: port_t do
    cl[c].id_used[p] := 0;
    cl[c].slot_used[p] := 0;
  endfor;
end;

function below_reserve(c: client_t; p: port_t): boolean;
begin
  return cl[c].slot_used[p] < Reserve;
end;

function slot_ok(c: client_t; p: port_t): boolean;
begin
  return cl[c].slot_used[p] < Cap & (below_reserve(c, p) | shared_used[p] < SharedSlots);
end;

-- counts rebuilt from the tables, for the invariants
function held_ids(c: client_t; p: port_t): 0..NumIds;
var n: 0..NumIds;
begin
  n := 0;
  for i: id_t do
    if ids[p][i].state != IdFree & !ids[p][i].discard & ids[p][i].owner = c then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function held_slots(c: client_t; p: port_t): 0..NumSlots;
var n: 0..NumSlots;
begin
  n := 0;
  for s: slot_t do
    if slots[p][s].busy & slots[p][s].owner = c then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function shared_held(p: port_t): 0..NumSlots;
var n: 0..NumSlots;
begin
  n := 0;
  for c: client_t do
    if cl[c].slot_used[p] > Reserve then
      n := n + cl[c].slot_used[p] - Reserve;
    endif;
  endfor;
  return n;
end;

function free_slots(p: port_t): 0..NumSlots;
var n: 0..NumSlots;
begin
  n := 0;
  for s: slot_t do
    if !slots[p][s].busy then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function unused_reserve(p: port_t): 0..NumSlots;
var n: 0..NumSlots;
begin
  n := 0;
  for c: client_t do
    if cl[c].slot_used[p] < Reserve then
      n := n + Reserve - cl[c].slot_used[p];
    endif;
  endfor;
  return n;
end;

-- order fifo entries of client c that name slot s of port p
function queued(c: client_t; p: port_t; s: slot_t): 0..OrderDepth;
var n: 0..OrderDepth;
begin
  n := 0;
  for k: position_t do
    if k < cl[c].fill & cl[c].fifo[k].port = p & cl[c].fifo[k].slot = s then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- kept ids that point at slot s of port p
function writers(p: port_t; s: slot_t): 0..NumIds;
var n: 0..NumIds;
begin
  n := 0;
  for i: id_t do
    if ids[p][i].state = IdBusy & !ids[p][i].discard & ids[p][i].slot = s then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function idle(): boolean;
begin
  for p: port_t do
    for i: id_t do
      if ids[p][i].state != IdFree then
        return false;
      endif;
    endfor;
    for s: slot_t do
      if slots[p][s].busy then
        return false;
      endif;
    endfor;
  endfor;
  for c: client_t do
    if cl[c].fill != 0 | cl[c].head_valid then
      return false;
    endif;
  endfor;
  return true;
end;

-- runs without kill check that the engine always drains by itself
ruleset k: boolean do
  startstate
  begin
    for p: port_t do
      for i: id_t do
        free_id(p, i);
        clear_mem(p, i);
      endfor;
      for s: slot_t do
        free_slot(p, s);
      endfor;
      shared_used[p] := 0;
    endfor;
    for c: client_t do
      clear_client(c);
    endfor;
    kill := false;
    kill_enabled := k;
  end;
endruleset;

ruleset c: client_t; p: port_t; l: len_t do
  rule "request"
    !kill & !cl[c].head_valid
  ==>
  begin
    cl[c].head_valid := true;
    cl[c].head_port := p;
    cl[c].head_len := l;
  end;
endruleset;

-- the hardware takes the lowest free id and slot, which is one of these cases
ruleset c: client_t; i: id_t; s: slot_t do
  rule "issue"
    !kill & cl[c].head_valid & cl[c].fill < OrderDepth &
    cl[c].id_used[cl[c].head_port] < Quota & slot_ok(c, cl[c].head_port) &
    ids[cl[c].head_port][i].state = IdFree & !slots[cl[c].head_port][s].busy
  ==>
  var p: port_t;
  begin
    p := cl[c].head_port;
    if mem[p][i].live then
      error "id issued while the memory still owes beats on it";
    endif;

    -- id and slot
    ids[p][i].state := IdBusy;
    ids[p][i].discard := false;
    ids[p][i].owner := c;
    ids[p][i].len := cl[c].head_len;
    ids[p][i].count := 0;
    ids[p][i].slot := s;
    slots[p][s].busy := true;
    slots[p][s].done := false;
    slots[p][s].owner := c;
    slots[p][s].len := cl[c].head_len;

    -- ar to the memory
    mem[p][i].live := true;
    mem[p][i].client := c;
    mem[p][i].seq := cl[c].issue_seq;
    mem[p][i].len := cl[c].head_len;
    mem[p][i].sent := 0;

    -- order fifo and counts
    cl[c].fifo[cl[c].fill].port := p;
    cl[c].fifo[cl[c].fill].slot := s;
    cl[c].fifo[cl[c].fill].len := cl[c].head_len;
    cl[c].fill := cl[c].fill + 1;
    cl[c].issue_seq := (cl[c].issue_seq + 1) % SeqMax;
    if !below_reserve(c, p) then
      shared_used[p] := shared_used[p] + 1;
    endif;
    cl[c].id_used[p] := cl[c].id_used[p] + 1;
    cl[c].slot_used[p] := cl[c].slot_used[p] + 1;
    cl[c].head_valid := false;
    undefine cl[c].head_port;
    undefine cl[c].head_len;
  end;
endruleset;

-- the memory returns any owed beat, so ids reorder and bursts interleave. the land register
-- of a port is read in the cycle after the last beat, before the next beat is registered.
ruleset p: port_t; i: id_t do
  rule "r beat"
    mem[p][i].live & forall j: id_t do ids[p][j].state != IdLanding endforall
  ==>
  var beat: len_t;
  var last: boolean;
  var s: slot_t;
  begin
    beat := mem[p][i].sent;
    last := (mem[p][i].sent = mem[p][i].len);

    -- engine side of the message
    if ids[p][i].state != IdBusy then
      error "r beat for an id that is not outstanding";
    endif;
    if last != (ids[p][i].count = ids[p][i].len) then
      error "rlast does not match the beat count";
    endif;
    if !ids[p][i].discard then
      s := ids[p][i].slot;
      if !slots[p][s].busy | slots[p][s].done | slots[p][s].owner != ids[p][i].owner then
        error "beat written to a slot that its burst does not hold";
      endif;
      slots[p][s].rob[ids[p][i].count].client := mem[p][i].client;
      slots[p][s].rob[ids[p][i].count].seq := mem[p][i].seq;
      slots[p][s].rob[ids[p][i].count].beat := beat;
      if last then
        slots[p][s].done := true;
      endif;
    endif;
    ids[p][i].count := ids[p][i].count + 1;
    if last then
      if ids[p][i].discard then
        free_id(p, i);
      else
        ids[p][i].state := IdLanding;
        undefine ids[p][i].len;
        undefine ids[p][i].count;
        undefine ids[p][i].slot;
      endif;
    endif;

    -- memory side
    if last then
      clear_mem(p, i);
    else
      mem[p][i].sent := mem[p][i].sent + 1;
    endif;
  end;

  rule "land"
    ids[p][i].state = IdLanding
  ==>
  begin
    cl[ids[p][i].owner].id_used[p] := cl[ids[p][i].owner].id_used[p] - 1;
    free_id(p, i);
  end;
endruleset;

-- a client takes one beat of its oldest burst once that burst is complete
ruleset c: client_t do
  rule "return beat"
    !kill & cl[c].fill > 0 & slots[cl[c].fifo[0].port][cl[c].fifo[0].slot].done
  ==>
  var p: port_t;
  var s: slot_t;
  var b: len_t;
  begin
    p := cl[c].fifo[0].port;
    s := cl[c].fifo[0].slot;
    b := cl[c].beat;
    if !slots[p][s].busy | slots[p][s].owner != c then
      error "client reads a slot that it does not hold";
    endif;
    if slots[p][s].rob[b].client != c then
      error "beat returned to a client that did not ask for it";
    endif;
    if slots[p][s].rob[b].seq != cl[c].deliver_seq | slots[p][s].rob[b].beat != b then
      error "beat returned out of order";
    endif;

    if b = cl[c].fifo[0].len then
      if cl[c].slot_used[p] > Reserve then
        shared_used[p] := shared_used[p] - 1;
      endif;
      cl[c].slot_used[p] := cl[c].slot_used[p] - 1;
      free_slot(p, s);
      for k: position_t do
        if k + 1 < cl[c].fill then
          cl[c].fifo[k] := cl[c].fifo[k + 1];
        endif;
      endfor;
      cl[c].fill := cl[c].fill - 1;
      undefine cl[c].fifo[cl[c].fill];
      cl[c].beat := 0;
      cl[c].deliver_seq := (cl[c].deliver_seq + 1) % SeqMax;
    else
      cl[c].beat := b + 1;
    endif;
  end;
endruleset;

-- kill flushes the clients, frees every slot and count, and marks owed ids for discard
rule "kill"
  kill_enabled & !kill
==>
begin
  kill := true;
  for c: client_t do
    clear_client(c);
  endfor;
  for p: port_t do
    shared_used[p] := 0;
    for i: id_t do
      if ids[p][i].state = IdBusy then
        ids[p][i].discard := true;
        undefine ids[p][i].owner;
      elsif ids[p][i].state = IdLanding then
        free_id(p, i);
      endif;
    endfor;
    for s: slot_t do
      free_slot(p, s);
    endfor;
  endfor;
end;

-- the command processor drops kill once the engine is idle
rule "kill done"
  kill & idle()
==>
begin
  for p: port_t do
    for i: id_t do
      if mem[p][i].live then
        error "idle while the memory still owes beats";
      endif;
    endfor;
  endfor;
  kill := false;
end;

-- ownership
invariant "memory owes beats only on outstanding ids"
  forall p: port_t do forall i: id_t do
    mem[p][i].live -> (ids[p][i].state = IdBusy & ids[p][i].count = mem[p][i].sent)
  endforall endforall;

invariant "a kept id writes a slot of its own client that waits for data"
  forall p: port_t do forall i: id_t do
    (ids[p][i].state = IdBusy & !ids[p][i].discard) ->
      (slots[p][ids[p][i].slot].busy & !slots[p][ids[p][i].slot].done &
       slots[p][ids[p][i].slot].owner = ids[p][i].owner &
       slots[p][ids[p][i].slot].len = ids[p][i].len)
  endforall endforall;

invariant "a slot holds one burst"
  forall p: port_t do forall s: slot_t do
    writers(p, s) <= 1 &
    (slots[p][s].busy ->
      (queued(slots[p][s].owner, p, s) = 1 &
       forall c: client_t do c = slots[p][s].owner | queued(c, p, s) = 0 endforall &
       (slots[p][s].done | writers(p, s) = 1)))
  endforall endforall;

invariant "queued bursts hold busy slots"
  forall c: client_t do forall k: position_t do
    k < cl[c].fill ->
      (slots[cl[c].fifo[k].port][cl[c].fifo[k].slot].busy &
       slots[cl[c].fifo[k].port][cl[c].fifo[k].slot].owner = c &
       slots[cl[c].fifo[k].port][cl[c].fifo[k].slot].len = cl[c].fifo[k].len)
  endforall endforall;

-- counts
invariant "a client has fewer bursts than sequence numbers"
  forall c: client_t do
    cl[c].fill <= SeqMax
  endforall;

invariant "id counts match the id table"
  forall c: client_t do forall p: port_t do
    cl[c].id_used[p] = held_ids(c, p)
  endforall endforall;

invariant "slot counts match the slot table"
  forall c: client_t do forall p: port_t do
    cl[c].slot_used[p] = held_slots(c, p)
  endforall endforall;

invariant "shared pool count matches the slots drawn past the reserves"
  forall p: port_t do
    shared_used[p] = shared_held(p)
  endforall;

invariant "every client finds its unused reserve free"
  forall p: port_t do
    free_slots(p) >= unused_reserve(p)
  endforall;

-- kill
invariant "kill leaves only discarded ids and no slots"
  kill -> forall p: port_t do
    (forall i: id_t do ids[p][i].state != IdLanding &
       (ids[p][i].state = IdBusy -> ids[p][i].discard) endforall) &
    (forall s: slot_t do !slots[p][s].busy endforall)
  endforall;

invariant "discarded ids are still owed by the memory"
  forall p: port_t do forall i: id_t do
    ids[p][i].discard -> (ids[p][i].state = IdBusy & mem[p][i].live)
  endforall endforall;

-- progress
liveness "the engine drains without kill"
  kill_enabled | idle();

liveness "kill ends"
  !kill;
