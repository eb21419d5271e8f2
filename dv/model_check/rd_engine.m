const
  NumPorts: 2;
  NumClients: 2;
  NumIds: 2;
  MaxLen: 1;
  Quota: 1;
  SeqMax: 3;
  OrderDepth: 2;

type
  port_t: scalarset(NumPorts);
  client_t: scalarset(NumClients);
  id_t: scalarset(NumIds);
  len_t: 0..MaxLen;
  count_t: 0..MaxLen+1;
  seq_t: 0..SeqMax-1;
  slot_t: 0..OrderDepth-1;
  fill_t: 0..OrderDepth;
  used_t: 0..Quota;

  tag_t: record
    client: client_t;
    seq: seq_t;
  end;

  -- engine id table and reorder buffer
  id_entry_t: record
    busy: boolean;
    discard: boolean;
    owner: client_t;
    len: len_t;
    count: count_t;
    done: boolean;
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
    id: id_t;
    len: len_t;
  end;

  client_state_t: record
    head_valid: boolean;
    head_port: port_t;
    head_len: len_t;
    issue_seq: seq_t;
    deliver_seq: seq_t;
    fifo: array [slot_t] of order_t;
    fill: fill_t;
    beat: len_t;
    used: array [port_t] of used_t;
  end;

var
  ids: array [port_t] of array [id_t] of id_entry_t;
  mem: array [port_t] of array [id_t] of mem_entry_t;
  cl: array [client_t] of client_state_t;
  kill: boolean;

procedure free_id(p: port_t; i: id_t);
begin
  ids[p][i].busy := false;
  ids[p][i].discard := false;
  ids[p][i].done := false;
  undefine ids[p][i].owner;
  undefine ids[p][i].len;
  undefine ids[p][i].count;
  undefine ids[p][i].rob;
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
    cl[c].used[p] := 0;
  endfor;
end;

-- the slot of a queued burst in its client's order fifo, or -1
function slot_of(c: client_t; p: port_t; i: id_t): 0..OrderDepth;
begin
  for s: slot_t do
    if s < cl[c].fill & cl[c].fifo[s].port = p & cl[c].fifo[s].id = i then
      return s;
    endif;
  endfor;
  return OrderDepth;
end;

function kept_ids(c: client_t; p: port_t): 0..NumIds;
var n: 0..NumIds;
begin
  n := 0;
  for i: id_t do
    if ids[p][i].busy & !ids[p][i].discard & ids[p][i].owner = c then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function idle(): boolean;
begin
  for p: port_t do
    for i: id_t do
      if ids[p][i].busy then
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

startstate
begin
  for p: port_t do
    for i: id_t do
      free_id(p, i);
      mem[p][i].live := false;
      undefine mem[p][i].client;
      undefine mem[p][i].seq;
      undefine mem[p][i].len;
      undefine mem[p][i].sent;
    endfor;
  endfor;
  for c: client_t do
    clear_client(c);
  endfor;
  kill := false;
end;

-- a client presents its next request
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

-- issue on any free id; the hardware takes the lowest, which is one of these cases
ruleset c: client_t; i: id_t do
  rule "issue"
    !kill & cl[c].head_valid & cl[c].used[cl[c].head_port] < Quota &
    !ids[cl[c].head_port][i].busy & cl[c].fill < OrderDepth
  ==>
  var p: port_t;
  begin
    p := cl[c].head_port;
    if mem[p][i].live then
      error "id issued while the memory still owes beats";
    endif;
    ids[p][i].busy := true;
    ids[p][i].discard := false;
    ids[p][i].owner := c;
    ids[p][i].len := cl[c].head_len;
    ids[p][i].count := 0;
    ids[p][i].done := false;
    mem[p][i].live := true;
    mem[p][i].client := c;
    mem[p][i].seq := cl[c].issue_seq;
    mem[p][i].len := cl[c].head_len;
    mem[p][i].sent := 0;
    cl[c].fifo[cl[c].fill].port := p;
    cl[c].fifo[cl[c].fill].id := i;
    cl[c].fifo[cl[c].fill].len := cl[c].head_len;
    cl[c].fill := cl[c].fill + 1;
    cl[c].issue_seq := (cl[c].issue_seq + 1) % SeqMax;
    cl[c].used[p] := cl[c].used[p] + 1;
    cl[c].head_valid := false;
    undefine cl[c].head_port;
    undefine cl[c].head_len;
  end;
endruleset;

-- the memory returns any owed beat: ids reorder and bursts interleave
ruleset p: port_t; i: id_t do
  rule "r beat"
    mem[p][i].live
  ==>
  var beat: len_t;
  var last: boolean;
  begin
    beat := mem[p][i].sent;
    last := (mem[p][i].sent = mem[p][i].len);

    -- engine side of the message
    if !ids[p][i].busy then
      error "r beat for an id that is not outstanding";
    endif;
    if ids[p][i].done then
      error "r beat past the end of its burst";
    endif;
    if last != (ids[p][i].count = ids[p][i].len) then
      error "rlast does not match the beat count";
    endif;
    if !ids[p][i].discard then
      ids[p][i].rob[ids[p][i].count].client := mem[p][i].client;
      ids[p][i].rob[beat].seq := mem[p][i].seq;
    endif;
    ids[p][i].count := ids[p][i].count + 1;
    if last then
      ids[p][i].done := true;
    endif;

    -- memory side
    if last then
      mem[p][i].live := false;
      undefine mem[p][i].client;
      undefine mem[p][i].seq;
      undefine mem[p][i].len;
      undefine mem[p][i].sent;
    else
      mem[p][i].sent := mem[p][i].sent + 1;
    endif;

    if ids[p][i].done & ids[p][i].discard then
      free_id(p, i);
    endif;
  end;
endruleset;

-- a client takes one beat of its oldest burst once that burst is complete
ruleset c: client_t do
  rule "return beat"
    !kill & cl[c].fill > 0 & ids[cl[c].fifo[0].port][cl[c].fifo[0].id].done
  ==>
  var p: port_t;
  var i: id_t;
  var b: len_t;
  begin
    p := cl[c].fifo[0].port;
    i := cl[c].fifo[0].id;
    b := cl[c].beat;
    if !ids[p][i].busy | ids[p][i].discard | ids[p][i].owner != c then
      error "client returns a burst it does not own";
    endif;
    if ids[p][i].rob[b].client != c | ids[p][i].rob[b].seq != cl[c].deliver_seq then
      error "beat returned out of order or with wrong data";
    endif;
    if b = ids[p][i].len then
      free_id(p, i);
      cl[c].used[p] := cl[c].used[p] - 1;
      for s: slot_t do
        if s + 1 < cl[c].fill then
          cl[c].fifo[s] := cl[c].fifo[s + 1];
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

-- kill: flush clients, free complete bursts, mark the rest for discard
rule "kill"
  !kill
==>
begin
  kill := true;
  for c: client_t do
    clear_client(c);
  endfor;
  for p: port_t do
    for i: id_t do
      if ids[p][i].busy then
        if ids[p][i].done then
          free_id(p, i);
        else
          ids[p][i].discard := true;
          undefine ids[p][i].rob;
        endif;
      endif;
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

invariant "memory owes beats only to outstanding ids"
  forall p: port_t do forall i: id_t do
    mem[p][i].live -> (ids[p][i].busy & !ids[p][i].done)
  endforall endforall;

invariant "every kept id is queued once by its owner"
  forall p: port_t do forall i: id_t do
    (ids[p][i].busy & !ids[p][i].discard) ->
      (slot_of(ids[p][i].owner, p, i) != OrderDepth &
       forall c: client_t do c = ids[p][i].owner | slot_of(c, p, i) = OrderDepth endforall)
  endforall endforall;

invariant "queued bursts hold kept ids"
  forall c: client_t do forall s: slot_t do
    s < cl[c].fill ->
      (ids[cl[c].fifo[s].port][cl[c].fifo[s].id].busy &
       !ids[cl[c].fifo[s].port][cl[c].fifo[s].id].discard &
       ids[cl[c].fifo[s].port][cl[c].fifo[s].id].owner = c)
  endforall endforall;

invariant "quota counts the kept ids"
  forall c: client_t do forall p: port_t do
    cl[c].used[p] = kept_ids(c, p)
  endforall endforall;

invariant "kill leaves only discarded ids"
  kill -> forall p: port_t do forall i: id_t do
    ids[p][i].busy -> ids[p][i].discard
  endforall endforall;

invariant "discarded ids are still owed by the memory"
  forall p: port_t do forall i: id_t do
    ids[p][i].discard -> (ids[p][i].busy & mem[p][i].live)
  endforall endforall;
