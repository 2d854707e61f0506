-- Reorder message model

const
  NSEQ: 8;
  WIN: 2;
  HALF: 4;
  NCTX: 2;
  NPKT: 4;
  CAP: 2;
  TOGGLES: 1;

type
  seq_t: 0..NSEQ-1;
  dist_t: 0..NSEQ;
  slot_t: 0..WIN-1;
  ctx_t: 0..NCTX-1;
  pkt_t: 0..NPKT-1;
  count_t: 0..NPKT;

  pkt_state_t: enum { P_IDLE, P_DESC, P_HELD, P_JOB, P_DONE, P_DROP };

  context_t: record
    synced: boolean;
    e: seq_t;
    held: array [slot_t] of boolean;
    handle: array [slot_t] of pkt_t;
    released: array [slot_t] of boolean;
    forward: array [slot_t] of boolean;
    armed: boolean;
    on_wheel: boolean;
  end;

  desc_t: record
    pkt: pkt_t;
    ctx: ctx_t;
    seq: seq_t;
    has_seq: boolean;
    tuser_en: boolean;
  end;

  job_t: record
    pkt: pkt_t;
  end;

  checker_t: record
    watch: seq_t;
    seen: boolean;
  end;

var
  ctxs: array [ctx_t] of context_t;
  pkts: array [pkt_t] of pkt_state_t;
  desc_q: array [pkt_t] of desc_t;
  desc_count: count_t;
  job_q: array [pkt_t] of job_t;
  job_count: count_t;
  due: array [ctx_t] of boolean;
  held_cells: count_t;
  sent: count_t;
  slice_en: boolean;
  toggles: 0..TOGGLES;
  check: array [ctx_t] of checker_t;

-- Serial helpers
function dist(a: seq_t; b: seq_t): seq_t;
begin
  return (a + NSEQ - b) % NSEQ;
end;

function inc(a: seq_t): seq_t;
begin
  return (a + 1) % NSEQ;
end;

-- Record a release and check order
procedure release(p: pkt_t; c: ctx_t; s: seq_t; in_order: boolean);
begin
  if pkts[p] != P_DESC & pkts[p] != P_HELD then
    error "release of a packet that is neither arriving nor held";
  endif;
  if in_order then
    if check[c].seen & s = check[c].watch then
      error "sequence number released twice";
    endif;
    if !ctxs[c].synced | s != ctxs[c].e then
      error "release out of serial order";
    endif;
    if s = check[c].watch then
      check[c].seen := true;
    endif;
  endif;
  pkts[p] := P_JOB;
  job_q[job_count].pkt := p;
  job_count := job_count + 1;
end;

procedure drop(p: pkt_t);
begin
  if pkts[p] != P_DESC then
    error "drop of a packet that is not arriving";
  endif;
  pkts[p] := P_DROP;
end;

procedure restart_checker(c: ctx_t);
begin
  check[c].seen := false;
end;

-- Move E one number on, releasing it if held
procedure step(c: ctx_t);
var slot: slot_t;
begin
  slot := ctxs[c].e % WIN;
  if ctxs[c].held[slot] then
    if pkts[ctxs[c].handle[slot]] != P_HELD then
      error "held slot without a held packet";
    endif;
    release(ctxs[c].handle[slot], c, ctxs[c].e, true);
    ctxs[c].held[slot] := false;
    undefine ctxs[c].handle[slot];
    ctxs[c].released[slot] := true;
    held_cells := held_cells - 1;
  else
    ctxs[c].released[slot] := false;
  endif;
  ctxs[c].forward[slot] := false;
  ctxs[c].e := inc(ctxs[c].e);
  if (ctxs[c].e + HALF) % NSEQ = check[c].watch then
    check[c].seen := false;
  endif;
end;

procedure release_run(c: ctx_t);
begin
  while ctxs[c].held[ctxs[c].e % WIN] do
    step(c);
  endwhile;
end;

procedure advance_to(c: ctx_t; target: seq_t);
begin
  while ctxs[c].e != target do
    step(c);
  endwhile;
  release_run(c);
end;

-- Release the packet at E and the run behind it
procedure release_at_e(c: ctx_t; p: pkt_t);
var slot: slot_t;
begin
  slot := ctxs[c].e % WIN;
  release(p, c, ctxs[c].e, true);
  ctxs[c].released[slot] := true;
  ctxs[c].forward[slot] := false;
  ctxs[c].e := inc(ctxs[c].e);
  if (ctxs[c].e + HALF) % NSEQ = check[c].watch then
    check[c].seen := false;
  endif;
  release_run(c);
end;

function count_held(): count_t;
var n: count_t;
begin
  n := 0;
  for p: pkt_t do
    if pkts[p] = P_HELD then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function any_held(c: ctx_t): boolean;
begin
  for s: slot_t do
    if ctxs[c].held[s] then
      return true;
    endif;
  endfor;
  return false;
end;

procedure flush(c: ctx_t);
var count: 0..WIN;
begin
  count := 0;
  while any_held(c) & count < WIN do
    step(c);
    count := count + 1;
  endwhile;
  ctxs[c].synced := false;
  undefine ctxs[c].e;
  for s: slot_t do
    undefine ctxs[c].released[s];
    undefine ctxs[c].forward[s];
  endfor;
  restart_checker(c);
end;

-- Hold a packet at distance 1 to WIN-1, or advance to it at the cap
procedure hold(c: ctx_t; p: pkt_t; s: seq_t);
var slot: slot_t;
begin
  slot := s % WIN;
  if held_cells + 1 > CAP then
    advance_to(c, s);
    if ctxs[c].e = s then
      release_at_e(c, p);
    else
      error "held-cap advance passed the packet";
    endif;
  else
    ctxs[c].held[slot] := true;
    ctxs[c].handle[slot] := p;
    pkts[p] := P_HELD;
    held_cells := held_cells + 1;
  endif;
end;

procedure update_timer(c: ctx_t);
begin
  if ctxs[c].synced & any_held(c) then
    ctxs[c].armed := true;
    ctxs[c].on_wheel := true;
  else
    ctxs[c].armed := false;
  endif;
end;

procedure classify(d: desc_t);
var c: ctx_t; slot: slot_t; dd: seq_t; behind: dist_t;
begin
  c := d.ctx;
  slot := d.seq % WIN;
  if !d.tuser_en then
    release(d.pkt, c, d.seq, false);
  elsif !slice_en | !d.has_seq then
    flush(c);
    release(d.pkt, c, d.seq, false);
  elsif !ctxs[c].synced then
    ctxs[c].synced := true;
    ctxs[c].e := d.seq;
    for s: slot_t do
      ctxs[c].held[s] := false;
      ctxs[c].released[s] := false;
      ctxs[c].forward[s] := true;
    endfor;
    restart_checker(c);
    release_at_e(c, d.pkt);
  else
    dd := dist(d.seq, ctxs[c].e);
    if dd = 0 then
      if ctxs[c].held[slot] then
        drop(d.pkt);
      else
        release_at_e(c, d.pkt);
      endif;
    elsif dd < WIN then
      if ctxs[c].held[slot] then
        drop(d.pkt);
      else
        hold(c, d.pkt, d.seq);
      endif;
    elsif dd < HALF then
      advance_to(c, (d.seq + NSEQ - (WIN - 1)) % NSEQ);
      if ctxs[c].e = d.seq then
        release_at_e(c, d.pkt);
      else
        hold(c, d.pkt, d.seq);
      endif;
    else
      behind := NSEQ - dd;
      if behind <= WIN & ctxs[c].released[slot] then
        drop(d.pkt);
      elsif behind <= WIN & ctxs[c].forward[slot] then
        if check[c].seen & d.seq = check[c].watch then
          error "forwarded number was already released";
        endif;
        if d.seq = check[c].watch then
          check[c].seen := true;
        endif;
        release(d.pkt, c, d.seq, false);
        ctxs[c].released[slot] := true;
        ctxs[c].forward[slot] := false;
      else
        drop(d.pkt);
      endif;
    endif;
  endif;
  update_timer(c);
end;

procedure timeout(c: ctx_t);
begin
  if !ctxs[c].on_wheel then
    error "timeout for a context that is not on the wheel";
  endif;
  if !ctxs[c].armed then
    ctxs[c].on_wheel := false;
  else
    while !ctxs[c].held[ctxs[c].e % WIN] do
      step(c);
    endwhile;
    release_run(c);
    if any_held(c) then
      ctxs[c].armed := true;
    else
      ctxs[c].armed := false;
      ctxs[c].on_wheel := false;
    endif;
  endif;
end;

-- Ingress sends a descriptor
ruleset c: ctx_t; s: seq_t; kind: 0..2 do
  rule "send"
    sent < NPKT & desc_count < 2
  ==>
  var p: pkt_t;
  begin
    p := sent;
    pkts[p] := P_DESC;
    desc_q[desc_count].pkt := p;
    desc_q[desc_count].ctx := c;
    desc_q[desc_count].seq := s;
    desc_q[desc_count].has_seq := kind != 1;
    desc_q[desc_count].tuser_en := kind != 2;
    desc_count := desc_count + 1;
    sent := sent + 1;
  endrule;
endruleset;

-- Configuration commit toggles the slice enable
rule "toggle enable"
  toggles < TOGGLES
==>
begin
  slice_en := !slice_en;
  toggles := toggles + 1;
endrule;

-- Classify the oldest descriptor
rule "classify arrival"
  desc_count > 0
==>
var d: desc_t;
begin
  d := desc_q[0];
  for i: 0..NPKT-2 do
    if i + 1 < desc_count then
      desc_q[i] := desc_q[i + 1];
    endif;
  endfor;
  desc_count := desc_count - 1;
  undefine desc_q[desc_count];
  if pkts[d.pkt] != P_DESC then
    error "descriptor for a packet that is not arriving";
  endif;
  classify(d);
endrule;

-- Wheel makes a context due at any time
ruleset c: ctx_t do
  rule "timer due"
    ctxs[c].on_wheel & !due[c]
  ==>
  begin
    due[c] := true;
  endrule;

  rule "classify timeout"
    due[c]
  ==>
  begin
    due[c] := false;
    timeout(c);
  endrule;
endruleset;

-- Queue manager takes the oldest handle
rule "enqueue"
  job_count > 0
==>
var p: pkt_t;
begin
  p := job_q[0].pkt;
  if pkts[p] != P_JOB then
    error "enqueue of a packet that was not released";
  endif;
  pkts[p] := P_DONE;
  for i: 0..NPKT-2 do
    if i + 1 < job_count then
      job_q[i] := job_q[i + 1];
    endif;
  endfor;
  job_count := job_count - 1;
  undefine job_q[job_count];
endrule;

-- Finished run
rule "quiescent"
  sent = NPKT & desc_count = 0 & job_count = 0 &
  forall c: ctx_t do !due[c] & !ctxs[c].on_wheel endforall
==>
begin
  for p: pkt_t do
    if pkts[p] != P_DONE & pkts[p] != P_DROP then
      error "packet neither delivered nor dropped at the end";
    endif;
  endfor;
endrule;

startstate
begin
  for c: ctx_t do
    ctxs[c].synced := false;
    undefine ctxs[c].e;
    for s: slot_t do
      ctxs[c].held[s] := false;
      undefine ctxs[c].handle[s];
      undefine ctxs[c].released[s];
      undefine ctxs[c].forward[s];
    endfor;
    ctxs[c].armed := false;
    ctxs[c].on_wheel := false;
    due[c] := false;
    check[c].watch := 0;
    restart_checker(c);
  endfor;
  for p: pkt_t do
    pkts[p] := P_IDLE;
    undefine desc_q[p];
    undefine job_q[p];
  endfor;
  desc_count := 0;
  job_count := 0;
  held_cells := 0;
  sent := 0;
  slice_en := true;
  toggles := 0;
endstartstate;

invariant "slot E never held"
  forall c: ctx_t do
    ctxs[c].synced -> !ctxs[c].held[ctxs[c].e % WIN]
  endforall;

invariant "unsynced context holds nothing"
  forall c: ctx_t do
    !ctxs[c].synced -> !any_held(c)
  endforall;

invariant "held packet is on the wheel"
  forall c: ctx_t do
    any_held(c) -> (ctxs[c].armed & ctxs[c].on_wheel)
  endforall;

invariant "held cells within cap and counted"
  held_cells <= CAP &
  held_cells = count_held();
