-- accumulator read-modify-write pipeline of one block unit, one cycle per rule

const
  SumDelay: 2;
  Latency: 4;
  Live: 3;
  Slots: 2;
  MaxProducts: 3;
  MaxValue: 3;
  OutDepth: 2;
  QuietLimit: 6;

type
  half_t: 0..1;
  slot_t: 0..Slots-1;
  value_t: 0..MaxValue;
  product_t: 0..1;
  age_t: 1..Latency;
  count_t: 0..MaxProducts;
  owed_t: 0..2;
  fill_t: 0..OutDepth;
  phase_t: enum { EnvStart, EnvIssue, EnvFinish };

  -- tracker entry, which also carries the block unit's view of the product
  entry_t: record
    valid: boolean;
    half: half_t;
    slot: slot_t;
    product: product_t;
    sum: value_t;
  end;

  stage_t: record
    valid: boolean;
    half: half_t;
    slot: slot_t;
    live: boolean;
    registered: boolean;
  end;

  request_t: record
    valid: boolean;
    half: half_t;
    slot: slot_t;
    product: product_t;
  end;

  drain_stage_t: record
    valid: boolean;
    slot: slot_t;
  end;

var
  -- accumulator
  track: array [age_t] of entry_t;
  stage: stage_t;
  sum: value_t;
  res_reg: value_t;
  ram: array [half_t] of array [slot_t] of value_t;
  rdata: array [half_t] of array [slot_t] of value_t;
  written: array [half_t] of array [slot_t] of boolean;
  open: array [half_t] of boolean;
  finish: array [half_t] of boolean;
  products: array [half_t] of count_t;
  returned: array [half_t] of count_t;
  draining: boolean;
  drain_half: half_t;
  drain_turn: half_t;
  drain_ptr: 0..Slots;
  drain_stage: drain_stage_t;
  out_fill: fill_t;
  kill: boolean;

  -- block array, dispatcher and the output assembler, which never stalls two cycles in a row
  out_stalled: boolean;
  req: request_t;
  phase: phase_t;
  env_half: half_t;
  issued: count_t;

  -- cycles with work pending and nothing moving
  quiet: 0..QuietLimit;

  -- reference: what the window's products add up to, the last result, results owed
  expect: array [half_t] of array [slot_t] of value_t;
  last: array [half_t] of array [slot_t] of value_t;
  owed: array [half_t] of array [slot_t] of owed_t;
  touched: array [half_t] of array [slot_t] of boolean;
  drained: array [half_t] of array [slot_t] of boolean;

procedure clear_entry(d: age_t);
begin
  track[d].valid := false;
  undefine track[d].half;
  undefine track[d].slot;
  undefine track[d].product;
  undefine track[d].sum;
end;

procedure clear_request();
begin
  req.valid := false;
  undefine req.half;
  undefine req.slot;
  undefine req.product;
end;

procedure clear_half(h: half_t);
begin
  open[h] := false;
  finish[h] := false;
  products[h] := 0;
  returned[h] := 0;
  for s: slot_t do
    written[h][s] := false;
    undefine ram[h][s];
    expect[h][s] := 0;
    last[h][s] := 0;
    touched[h][s] := false;
    drained[h][s] := false;
  endfor;
end;

function capped(v: 0..MaxValue+1): value_t;
begin
  if v > MaxValue then
    return MaxValue;
  endif;
  return v;
end;

function accepting(h: half_t): boolean;
begin
  return open[h] & !(draining & drain_half = h);
end;

function matches(d: age_t): boolean;
begin
  return req.valid & track[d].valid & track[d].half = req.half & track[d].slot = req.slot;
end;

function stalled(): boolean;
begin
  for d: age_t do
    if d < Live & matches(d) then
      return true;
    endif;
  endfor;
  return false;
end;

function ready(): boolean;
begin
  return req.valid & accepting(req.half) & !stalled() & !kill;
end;

function busy(): boolean;
begin
  for d: age_t do
    if track[d].valid then
      return true;
    endif;
  endfor;
  return stage.valid | draining | drain_stage.valid | out_fill != 0 | open[0] | open[1];
end;

-- an open window that is not finished waits on the dispatcher, not on the accumulator
function pending(): boolean;
begin
  for d: age_t do
    if track[d].valid then
      return true;
    endif;
  endfor;
  return stage.valid | draining | drain_stage.valid | out_fill != 0 | finish[0] | finish[1];
end;

startstate
begin
  for d: age_t do
    clear_entry(d);
  endfor;
  stage.valid := false;
  undefine stage.half;
  undefine stage.slot;
  undefine stage.live;
  undefine stage.registered;
  undefine sum;
  undefine res_reg;
  for h: half_t do
    clear_half(h);
    for s: slot_t do
      undefine rdata[h][s];
      owed[h][s] := 0;
    endfor;
  endfor;
  draining := false;
  undefine drain_half;
  drain_turn := 0;
  drain_ptr := 0;
  drain_stage.valid := false;
  undefine drain_stage.slot;
  out_fill := 0;
  kill := false;
  out_stalled := false;
  quiet := 0;
  clear_request();
  phase := EnvStart;
  env_half := 0;
  issued := 0;
end;

ruleset take: boolean; new_slot: slot_t; new_product: product_t; end_window: boolean;
        out_ready: boolean; kill_now: boolean do
rule "cycle"
  -- products of a window follow the handshake of its start
  (!take | (!kill & !kill_now & phase = EnvIssue & issued < MaxProducts)) &
  (take | (new_slot = 0 & new_product = 0)) &
  (!end_window | phase = EnvIssue) &
  (!kill_now | !kill) &
  (out_ready | !out_stalled)
==>
var
  fire: boolean;
  live: boolean;
  registered: boolean;
  compute_read: boolean;
  result: boolean;
  res: value_t;
  res_half: half_t;
  res_slot: slot_t;
  wctl_valid: boolean;
  wctl_fire: boolean;
  moved: boolean;
  drain_start: boolean;
  drain_read: boolean;
  drain_done: boolean;
  drain_slot: slot_t;
  found: boolean;
  value: value_t;
  old_sum: value_t;
  old_res: value_t;
  old_rdata: array [half_t] of array [slot_t] of value_t;
  old_written: array [half_t] of array [slot_t] of boolean;
  old_stage: stage_t;
  old_drain_stage: drain_stage_t;
begin
  -- this cycle's signals, from the registers
  fire := ready();
  live := matches(Live);
  registered := matches(Latency);
  compute_read := fire & !live & !registered;
  result := track[Latency].valid;
  if result then
    res := capped(track[Latency].sum + track[Latency].product);
    res_half := track[Latency].half;
    res_slot := track[Latency].slot;
  else
    undefine res;
    undefine res_half;
    undefine res_slot;
  endif;

  wctl_valid := phase = EnvStart | phase = EnvFinish;
  wctl_fire := wctl_valid & !kill & (phase = EnvFinish | !open[env_half]);

  drain_start := !draining & open[drain_turn] & finish[drain_turn] &
      returned[drain_turn] = products[drain_turn] & !kill;
  found := false;
  undefine drain_slot;
  if draining then
    for s: slot_t do
      if !found & s >= drain_ptr & written[drain_half][s] then
        found := true;
        drain_slot := s;
      endif;
    endfor;
  endif;
  drain_read := draining & found & out_fill + (drain_stage.valid ? 1 : 0) < OutDepth & !kill;
  drain_done := draining & !found & !kill;

  -- deadlock: work is pending and nothing has moved for too long
  moved := fire | wctl_fire | result | drain_start | drain_read | drain_done | drain_stage.valid |
      (out_ready & out_fill > 0);
  if !moved & (req.valid | wctl_valid | pending()) then
    if quiet = QuietLimit then
      error "no progress with work pending";
    endif;
    quiet := quiet + 1;
  else
    quiet := 0;
  endif;
  out_stalled := !out_ready & out_fill > 0;

  -- port and hazard checks
  if compute_read & drain_read & req.half = drain_half & req.slot = drain_slot then
    error "compute and drain share a ram read port";
  endif;
  if compute_read & owed[req.half][req.slot] != 0 then
    error "ram read of a slot whose result is still owed";
  endif;
  if track[SumDelay].valid & !kill then
    if owed[track[SumDelay].half][track[SumDelay].slot] != 1 then
      error "sum taken while an older result is owed";
    endif;
    if sum != last[track[SumDelay].half][track[SumDelay].slot] then
      error "sum is not the last result of its slot";
    endif;
  endif;
  if stage.valid & stage.live & !(result & res_half = stage.half & res_slot = stage.slot) then
    error "live bypass without its result";
  endif;

  -- keep the values the stages read before they change
  if isundefined(sum) then
    undefine old_sum;
  else
    old_sum := sum;
  endif;
  if isundefined(res_reg) then
    undefine old_res;
  else
    old_res := res_reg;
  endif;
  old_rdata := rdata;
  old_written := written;
  old_stage := stage;
  old_drain_stage := drain_stage;

  -- tracker, the unit takes the sum SumDelay cycles after the handshake
  for d := Latency to 2 by -1 do
    track[d] := track[d-1];
  endfor;
  if fire then
    track[1].valid := true;
    track[1].half := req.half;
    track[1].slot := req.slot;
    track[1].product := req.product;
    undefine track[1].sum;
  else
    clear_entry(1);
  endif;
  if track[SumDelay+1].valid & !isundefined(old_sum) then
    track[SumDelay+1].sum := old_sum;
  endif;

  -- ram reads load the read data registers
  for h: half_t do
    for s: slot_t do
      undefine rdata[h][s];
    endfor;
  endfor;
  if compute_read & old_written[req.half][req.slot] then
    rdata[req.half][req.slot] := ram[req.half][req.slot];
  endif;
  if drain_read then
    rdata[drain_half][drain_slot] := ram[drain_half][drain_slot];
  endif;

  -- data stage loads the sum register
  undefine sum;
  if old_stage.valid then
    if old_stage.live then
      sum := res;
    elsif old_stage.registered then
      sum := old_res;
    elsif old_written[old_stage.half][old_stage.slot] then
      sum := old_rdata[old_stage.half][old_stage.slot];
    else
      sum := 0;
    endif;
    if !kill then
      written[old_stage.half][old_stage.slot] := true;
    endif;
  endif;
  if fire then
    stage.valid := true;
    stage.half := req.half;
    stage.slot := req.slot;
    stage.live := live;
    stage.registered := registered;
  else
    stage.valid := false;
    undefine stage.half;
    undefine stage.slot;
    undefine stage.live;
    undefine stage.registered;
  endif;

  -- result written straight into the ram
  undefine res_reg;
  if result then
    res_reg := res;
    if owed[res_half][res_slot] = 0 then
      error "result with no product";
    endif;
    owed[res_half][res_slot] := owed[res_half][res_slot] - 1;
    if !kill then
      ram[res_half][res_slot] := res;
      last[res_half][res_slot] := res;
      returned[res_half] := returned[res_half] + 1;
    endif;
  endif;

  -- reference update at the handshake
  if fire then
    owed[req.half][req.slot] := owed[req.half][req.slot] + 1;
    expect[req.half][req.slot] := capped(expect[req.half][req.slot] + req.product);
    touched[req.half][req.slot] := true;
  endif;

  -- drained blocks, all-zero ones are dropped
  if out_ready & out_fill > 0 then
    out_fill := out_fill - 1;
  endif;
  if old_drain_stage.valid & !kill then
    value := old_rdata[drain_half][old_drain_stage.slot];
    if value != expect[drain_half][old_drain_stage.slot] then
      error "drained block differs from its products";
    endif;
    if drained[drain_half][old_drain_stage.slot] then
      error "block drained twice";
    endif;
    drained[drain_half][old_drain_stage.slot] := true;
    if value != 0 then
      out_fill := out_fill + 1;
    endif;
  endif;
  if drain_read then
    drain_stage.valid := true;
    drain_stage.slot := drain_slot;
    drain_ptr := drain_slot + 1;
  else
    drain_stage.valid := false;
    undefine drain_stage.slot;
  endif;
  if drain_done then
    for s: slot_t do
      if touched[drain_half][s] & !drained[drain_half][s] then
        error "window closed with a block not drained";
      endif;
    endfor;
    clear_half(drain_half);
    draining := false;
    drain_turn := 1 - drain_turn;
    undefine drain_half;
    drain_ptr := 0;
  endif;
  if drain_start then
    draining := true;
    drain_half := drain_turn;
    drain_ptr := 0;
  endif;

  -- window control
  if wctl_fire then
    if phase = EnvStart then
      open[env_half] := true;
      phase := EnvIssue;
    else
      finish[env_half] := true;
      products[env_half] := issued;
      phase := EnvStart;
      env_half := 1 - env_half;
      issued := 0;
    endif;
  endif;
  if end_window then
    phase := EnvFinish;
  endif;

  -- next request of the block array
  if fire | !req.valid then
    if take then
      req.valid := true;
      req.half := env_half;
      req.slot := new_slot;
      req.product := new_product;
      issued := issued + 1;
    else
      clear_request();
    endif;
  endif;

  -- kill drops every window and keeps taking the results still in the unit
  if kill_now then
    kill := true;
    clear_request();
    clear_half(0);
    clear_half(1);
    draining := false;
    undefine drain_half;
    drain_turn := 0;
    drain_ptr := 0;
    drain_stage.valid := false;
    undefine drain_stage.slot;
    out_fill := 0;
    phase := EnvStart;
    env_half := 0;
    issued := 0;
  elsif kill & !busy() then
    kill := false;
  endif;
end;
endruleset;

invariant "at most two products of one slot in the unit"
  forall h: half_t do forall s: slot_t do
    owed[h][s] <= 2
  endforall endforall;

invariant "kill holds no window"
  kill -> (!open[0] & !open[1] & !draining);

invariant "results never outrun products"
  forall h: half_t do
    finish[h] -> returned[h] <= products[h]
  endforall;

cover "product taken with the result as it arrives"
  stage.valid & stage.live;

cover "product taken with the registered result"
  stage.valid & stage.registered;

cover "compute on one half while the other drains"
  draining & stage.valid & stage.half != drain_half;

cover "kill with a result still in the unit"
  kill & track[Latency].valid;

cover "drained block of zero dropped"
  drain_stage.valid & !isundefined(drain_half) & rdata[drain_half][drain_stage.slot] = 0;
