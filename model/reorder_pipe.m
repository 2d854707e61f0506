-- Reorder classification pipeline model

const
  NSEQ: 8;
  WIN: 2;
  HALF: 4;
  NCTX: 2;
  NARR: 4;
  FIFO: 2;
  CAP: 2;
  GUARD: 3;

type
  seq_t: 0..NSEQ-1;
  slot_t: 0..WIN-1;
  ctx_t: 0..NCTX-1;
  count_t: 0..NARR;
  tag_t: 0..NARR + 2;
  cells_t: 0..CAP + 1;

  row_t: record
    synced: boolean;
    e: seq_t;
    held: array [slot_t] of boolean;
    armed: boolean;
    on_wheel: boolean;
  end;

  op_t: record
    valid: boolean;
    timer: boolean;
    ctx: ctx_t;
    seq: seq_t;
    tag: tag_t;
  end;

  stage_t: record
    op: op_t;
    row: row_t;
    released: 0..WIN + 1;
    held_delta: 0..1;
  end;

var
  -- design state
  ram: array [ctx_t] of row_t;
  fifo: array [0..FIFO-1] of op_t;
  fifo_count: 0..FIFO;
  phase: boolean;
  skipped: 0..GUARD;
  due: array [ctx_t] of boolean;
  s0: op_t;
  s0_row: row_t;
  stage_a: stage_t;
  stage_b: stage_t;
  held_cells: cells_t;
  -- architectural reference, updated at issue
  ref: array [ctx_t] of row_t;
  ref_cells: cells_t;
  ref_out: array [tag_t] of row_t;
  ref_cells_before: array [tag_t] of cells_t;
  arrived: count_t;
  issued_timers: 0..2;

function dist(a: seq_t; b: seq_t): seq_t;
begin
  return (a + NSEQ - b) % NSEQ;
end;

-- Sequential classification of one operation
procedure classify(var r: row_t; var cells: cells_t; op: op_t; cells_seen: cells_t;
                   var released: 0..WIN + 1; var held_delta: 0..1);
var d: seq_t; target: seq_t; slot: slot_t; advanced: boolean;
begin
  released := 0;
  held_delta := 0;
  advanced := false;
  if op.timer then
    if !r.armed then
      r.on_wheel := false;
      return;
    endif;
    while !r.held[r.e % WIN] do
      r.e := (r.e + 1) % NSEQ;
    endwhile;
    advanced := true;
  elsif !r.synced then
    r.synced := true;
    r.e := (op.seq + 1) % NSEQ;
    for s: slot_t do
      r.held[s] := false;
    endfor;
  else
    d := dist(op.seq, r.e);
    slot := op.seq % WIN;
    if d = 0 then
      if !r.held[slot] then
        r.e := (r.e + 1) % NSEQ;
        advanced := true;
      endif;
    elsif d < WIN then
      if !r.held[slot] then
        if cells_seen + 1 > CAP then
          while r.e != op.seq do
            if r.held[r.e % WIN] then
              r.held[r.e % WIN] := false;
              released := released + 1;
            endif;
            r.e := (r.e + 1) % NSEQ;
          endwhile;
          r.e := (r.e + 1) % NSEQ;
          advanced := true;
        else
          r.held[slot] := true;
          held_delta := 1;
        endif;
      endif;
    elsif d < HALF then
      target := (op.seq + NSEQ - (WIN - 1)) % NSEQ;
      while r.e != target do
        if r.held[r.e % WIN] then
          r.held[r.e % WIN] := false;
          released := released + 1;
        endif;
        r.e := (r.e + 1) % NSEQ;
      endwhile;
      advanced := true;
      if cells_seen + 1 > CAP then
        while r.e != op.seq do
          if r.held[r.e % WIN] then
            r.held[r.e % WIN] := false;
            released := released + 1;
          endif;
          r.e := (r.e + 1) % NSEQ;
        endwhile;
        r.e := (r.e + 1) % NSEQ;
      else
        r.held[slot] := true;
        held_delta := 1;
      endif;
    endif;
  endif;
  if advanced then
    while r.held[r.e % WIN] do
      r.held[r.e % WIN] := false;
      released := released + 1;
      r.e := (r.e + 1) % NSEQ;
    endwhile;
  endif;
  cells := cells + held_delta - released;
  if r.synced & (exists s: slot_t do r.held[s] endexists) then
    r.armed := true;
    r.on_wheel := true;
  else
    r.armed := false;
  endif;
end;

function due_count(): 0..NCTX;
var n: 0..NCTX;
begin
  n := 0;
  for x: ctx_t do
    if due[x] then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function rows_equal(a: row_t; b: row_t): boolean;
begin
  if a.synced != b.synced | a.armed != b.armed | a.on_wheel != b.on_wheel then
    return false;
  endif;
  if a.synced & a.e != b.e then
    return false;
  endif;
  for s: slot_t do
    if a.held[s] != b.held[s] then
      return false;
    endif;
  endfor;
  return true;
end;

-- One clock cycle, with an optional arrival and an optional wheel event
ruleset arrive: 0..1; c: ctx_t; s: seq_t; tick: 0..NCTX do
  rule "cycle"
    (arrive = 0 | (arrived < NARR & fifo_count < FIFO)) &
    (arrive = 1 | (c = 0 & s = 0)) &
    (tick = NCTX | (ram[tick].on_wheel & !due[tick] & issued_timers + due_count() < 2))
  ==>
  var issue: op_t; next_a: stage_t; next_b: stage_t; cells_seen: cells_t;
      scratch: cells_t; row: row_t; released: 0..WIN + 1; held_delta: 0..1;
  begin
    -- write stage: the row and counter of the op in stage B
    if stage_b.op.valid then
      ram[stage_b.op.ctx] := stage_b.row;
      held_cells := held_cells + stage_b.held_delta - stage_b.released;
    endif;

    -- stage B: classify with the forwarded row and the counter as it stood
    next_b.op.valid := false;
    if stage_a.op.valid then
      row := stage_a.row;
      cells_seen := held_cells;
      if stage_b.op.valid then
        cells_seen := cells_seen + stage_b.held_delta - stage_b.released;
      endif;
      if cells_seen != ref_cells_before[stage_a.op.tag] then
        error "cap check saw a stale held count";
      endif;
      scratch := cells_seen;
      classify(row, scratch, stage_a.op, cells_seen, released, held_delta);
      if !rows_equal(row, ref_out[stage_a.op.tag]) then
        error "pipeline row differs from sequential classification";
      endif;
      next_b.op := stage_a.op;
      next_b.row := row;
      next_b.released := released;
      next_b.held_delta := held_delta;
    endif;

    -- stage A: RAM data, or the row of the op in stage B on the same context
    next_a.op.valid := false;
    if s0.valid then
      next_a.op := s0;
      if stage_a.op.valid & stage_a.op.ctx = s0.ctx then
        error "ops on one context issued one cycle apart";
      endif;
      if stage_b.op.valid & stage_b.op.ctx = s0.ctx then
        next_a.row := stage_b.row;
      else
        next_a.row := s0_row;
      endif;
    endif;

    -- issue on even cycles, arrivals first, a waiting timer after GUARD slots
    issue.valid := false;
    if !phase then
      if fifo_count > 0 & (skipped < GUARD | !(exists x: ctx_t do due[x] endexists)) then
        issue := fifo[0];
        for i: 0..FIFO-2 do
          fifo[i] := fifo[i + 1];
        endfor;
        fifo_count := fifo_count - 1;
        undefine fifo[fifo_count];
        if exists x: ctx_t do due[x] endexists then
          skipped := skipped + 1;
        endif;
      elsif exists x: ctx_t do due[x] endexists then
        for x: ctx_t do
          if due[x] & !issue.valid then
            issue.valid := true;
            issue.timer := true;
            issue.ctx := x;
            undefine issue.seq;
            due[x] := false;
          endif;
        endfor;
        skipped := 0;
        issue.tag := NARR + issued_timers;
        issued_timers := issued_timers + 1;
      endif;
      if issue.valid & stage_b.op.valid then
        error "row write and row read in one cycle";
      endif;
      if issue.valid then
        ref_cells_before[issue.tag] := ref_cells;
        row := ref[issue.ctx];
        classify(row, ref_cells, issue, ref_cells, released, held_delta);
        ref[issue.ctx] := row;
        ref_out[issue.tag] := row;
      endif;
    endif;
    phase := !phase;

    -- arrival into the FIFO
    if arrive = 1 then
      fifo[fifo_count].valid := true;
      fifo[fifo_count].timer := false;
      fifo[fifo_count].ctx := c;
      fifo[fifo_count].seq := s;
      fifo[fifo_count].tag := arrived;
      fifo_count := fifo_count + 1;
      arrived := arrived + 1;
    endif;

    -- wheel marks a context due
    if tick < NCTX then
      due[tick] := true;
    endif;

    -- row read of the issued op, as the RAM holds it at the end of this cycle
    s0 := issue;
    if issue.valid then
      s0_row := ram[issue.ctx];
    else
      undefine s0_row;
    endif;
    stage_a := next_a;
    stage_b := next_b;
  endrule;
endruleset;

startstate
begin
  for c: ctx_t do
    ram[c].synced := false;
    undefine ram[c].e;
    for s: slot_t do
      ram[c].held[s] := false;
    endfor;
    ram[c].armed := false;
    ram[c].on_wheel := false;
    ref[c] := ram[c];
    due[c] := false;
  endfor;
  for i: 0..FIFO-1 do
    undefine fifo[i];
  endfor;
  fifo_count := 0;
  phase := false;
  skipped := 0;
  s0.valid := false;
  undefine s0.timer;
  undefine s0.ctx;
  undefine s0.seq;
  undefine s0.tag;
  undefine s0_row;
  undefine stage_a;
  stage_a.op.valid := false;
  undefine stage_b;
  stage_b.op.valid := false;
  held_cells := 0;
  ref_cells := 0;
  for i: tag_t do
    undefine ref_out[i];
    undefine ref_cells_before[i];
  endfor;
  arrived := 0;
  issued_timers := 0;
endstartstate;

invariant "slot E never held"
  forall c: ctx_t do
    ref[c].synced -> !ref[c].held[ref[c].e % WIN]
  endforall;

invariant "held cells within cap"
  ref_cells <= CAP;

invariant "bounded arrival wait"
  fifo_count <= FIFO;
