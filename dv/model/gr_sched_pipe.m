-- Grimsby-RTR scheduler pipeline, one rule per clock cycle.

-- RULE VARIANTS
const
  ADMIT_RULE     : 1;   -- 0: threshold room only, 1: free shared cells also cover the rank
  CANDIDATE_RULE : 1;   -- 0: VC picked before room, 1: VC is a candidate only with room or a continuation
  MATCH_MASK     : 1;   -- 0: grants of an output already matched in the engine go out, 1: masked in the accept cycle
  MASKED_CHARGE  : 0;   -- 1: a masked grant is still charged in the room rank
  FLUSH_CLEAR    : 1;   -- 0: the flush clears the counts only, 1: also the registered free record

-- SIZES
  PORTS      : 2;
  VCS        : 2;       -- one class
  MAXPKT     : 2;       -- largest packet in cells
  IBUF       : 2;       -- input buffer cells per port
  RESERVE    : 2;       -- output cells reserved per VC, one largest packet
  SHARED     : 1;       -- output shared pool
  ALPHA      : 2;       -- dynamic threshold factor
  MAXITER    : 3;
  REQCELLS   : 3;       -- unscheduled count saturates here
  RESET_ITERS  : 3;     -- lowest iteration count at reset, one start state per count up to MAXITER
  ITER_CHANGES : 0;     -- writes of the iteration register per run
  WAIT_BOUND : 7;       -- slots a persistent request may wait, inside the scheduling bound (21 here)
  QUIET_OUT  : 1;       -- gets VC 0 from input 0 only
  OFFERED    : 2;       -- packets input 0 offers in a run
  OFFERED_OTHER : 2;    -- packets every other input offers in a run
  FLUSHES    : 0;       -- flushes of output FLUSH_OUT per run, 1 in the flush run of the Makefile
  FLUSH_OUT  : 1;
  WATCH_IN   : 0;       -- the VOQ whose wait is counted
  WATCH_OUT  : 0;
  WATCH_VC   : 1;

type
  port_t  : 0..PORTS-1;
  vc_t    : 0..VCS-1;
  size_t  : 1..MAXPKT;
  slot_t  : 0..IBUF-1;
  eng_t   : 0..MAXITER-1;   -- slots until the engine issues
  iter_t  : 1..MAXITER;
  ocnt_t  : 0..2 * RESERVE + SHARED + 2 * MAXPKT;   -- wide enough to hold an overbooking
  reqc_t  : 0..REQCELLS;
  wait_t  : 0..WAIT_BOUND;

  cell_t : record
    first    : boolean;
    size     : size_t;      -- cells in its packet
    parity   : boolean;     -- packet parity along the VOQ
    admitted : boolean;     -- first cells only, set when the packet is reserved
  end;

  voq_t : record
    count  : 0..IBUF;
    sched  : 0..IBUF;       -- head cells already claimed
    parity : boolean;       -- parity of the next packet to arrive
    cell   : array [slot_t] of cell_t;
  end;

  snap_t : record
    count : reqc_t;
    first : array [0..REQCELLS-1] of boolean;
  end;

  grant_t : record
    valid   : boolean;
    input   : port_t;
    vc      : vc_t;
    checked : boolean;      -- room was checked, so the grant may take a first cell
    masked  : boolean;      -- claim beyond the unscheduled count
    stale   : boolean;      -- the output was matched in the engine's last iteration
  end;

  engine_t : record
    active : boolean;
    age    : 0..MAXITER;    -- iterations done
    out_of : array [port_t] of boolean;              -- output match flop
    out_new : array [port_t] of boolean;             -- accept registered in the row, not yet in out_of
    in_out : array [port_t] of port_t;               -- per input, undefined when unmatched
    in_vc  : array [port_t] of vc_t;
    grant  : array [port_t] of grant_t;              -- per output, grant cycle to accept cycle
  end;

  reasm_t : record
    left   : 0..MAXPKT;     -- cells still expected, 0 when idle
    size   : size_t;        -- undefined when idle
    parity : boolean;       -- parity of the next packet expected
  end;

  phase_t : enum { GRANT_CYCLE, ACCEPT_CYCLE };
  record_t : 0..VCS;        -- free record of one cell on a VC, VCS when none
  flush_t : enum { FLUSH_IDLE, FLUSH_COMMAND, FLUSH_BUSY };

var
  phase    : phase_t;
  voq      : array [port_t] of array [port_t] of array [vc_t] of voq_t;
  snap     : array [port_t] of array [port_t] of array [vc_t] of snap_t;
  engine   : array [eng_t] of engine_t;
  iters    : iter_t;
  iters_q  : iter_t;          -- sampled at the end of an accept cycle for the next start
  changes  : 0..ITER_CHANGES;

  grant_ptr  : array [port_t] of port_t;
  accept_ptr : array [port_t] of port_t;
  vc_ptr     : array [port_t] of array [port_t] of vc_t;

  used     : array [port_t] of array [vc_t] of ocnt_t;   -- occupied plus reserved
  room_reg : array [port_t] of array [vc_t] of ocnt_t;   -- counters registered for the room terms
  charged  : array [port_t] of 0..MAXITER;               -- grants of the last grant cycle that may start a packet
  done     : array [port_t] of array [vc_t] of ocnt_t;   -- cells of whole packets in the obuf
  free_in  : array [port_t] of record_t;                 -- ob_free at the scheduler input this cycle
  free_q   : array [port_t] of record_t;                 -- ob_free registered at the input
  flush    : flush_t;
  flushes  : 0..FLUSHES;
  reasm    : array [port_t] of array [port_t] of array [vc_t] of reasm_t;

  offered  : array [port_t] of 0..OFFERED;
  waited   : wait_t;
  claimed  : boolean;

-- OUTPUT SPACE
function shared_use(n : ocnt_t) : ocnt_t;
begin
  if n > RESERVE then return n - RESERVE; else return 0; endif;
end;

function unused_reserve(n : ocnt_t) : ocnt_t;
begin
  if n < RESERVE then return RESERVE - n; else return 0; endif;
end;

-- Room terms are registered a cycle ahead, before the last accept cycle folds and before
-- later frees. Every grant of the grant cycle before that may take a first cell counts as
-- one largest packet on top of the rank, whether or not it is accepted.
function room_ok(o : port_t; v : vc_t; rank : iter_t) : boolean;
var old : array [vc_t] of ocnt_t;
var free_shared : -2 * MAXPKT..SHARED;
var threshold : -2 * (2 * MAXPKT + SHARED)..ALPHA * SHARED;
var need : 0..2 * MAXITER * MAXPKT;
begin
  for w : vc_t do
    old[w] := room_reg[o][w];
  endfor;
  free_shared := SHARED;
  for w : vc_t do
    free_shared := free_shared - shared_use(old[w]);
  endfor;
  need := (rank + charged[o]) * MAXPKT;
  threshold := ALPHA * free_shared - shared_use(old[v]);
  if threshold < 0 then threshold := 0; endif;

  if unused_reserve(old[v]) + threshold < need then return false; endif;
  if ADMIT_RULE = 1 & free_shared + unused_reserve(old[v]) < need then return false; endif;
  return true;
end;

-- REQUESTS
-- A grant can take at most the cell at its claim priority, so only cells up to there count.
function next_has_first(i : port_t; o : port_t; v : vc_t; upto : eng_t) : boolean;
begin
  return exists k : 0..REQCELLS-1 do
    k <= upto & k < snap[i][o][v].count & snap[i][o][v].first[k]
  endexists;
end;

-- Rank 1 is the youngest active engine.
function rank_of(e : eng_t) : iter_t;
var r : iter_t;
begin
  r := 1;
  for f : eng_t do
    if f != e & engine[f].active then
      if engine[f].age < engine[e].age then r := r + 1; endif;
    endif;
  endfor;
  return r;
end;

-- An engine with k younger engines starts its grant and accept searches k * PORTS / MAXITER
-- ports past the pointers, so engines that share a one-cell VOQ do not all grant it.
function search_offset(rank : iter_t) : port_t;
begin
  return ((rank - 1) * PORTS / MAXITER) % PORTS;
end;

function crosspoint_requests(i : port_t; o : port_t) : boolean;
begin
  return exists v : vc_t do snap[i][o][v].count > 0 endexists;
end;

function alone(i : port_t; o : port_t) : boolean;
begin
  return crosspoint_requests(i, o) &
    !(exists p : port_t do p != o & crosspoint_requests(i, p) endexists) &
    !(exists p : port_t do p != i & crosspoint_requests(p, o) endexists);
end;

-- Claim order of two engines at one input: true when e goes before f.
function claims_before(i : port_t; e : eng_t; f : eng_t) : boolean;
var lone : boolean;
begin
  lone := exists o : port_t do alone(i, o) endexists;
  if lone then
    return engine[e].age > engine[f].age;
  else
    return engine[e].age < engine[f].age;
  endif;
end;

-- Engines that claim ahead of e at input i.
function claim_index(i : port_t; e : eng_t) : eng_t;
var n : eng_t;
begin
  n := 0;
  for f : eng_t do
    if f != e & engine[f].active then
      if claims_before(i, f, e) then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function vc_eligible(i : port_t; o : port_t; v : vc_t; e : eng_t) : boolean;
begin
  if snap[i][o][v].count = 0 then return false; endif;
  if CANDIDATE_RULE = 1 & next_has_first(i, o, v, claim_index(i, e)) then
    return room_ok(o, v, rank_of(e));
  endif;
  return true;
end;

-- Candidate VC of a crosspoint in one engine, VCS when none.
function candidate(i : port_t; o : port_t; e : eng_t) : 0..VCS;
var v : vc_t;
begin
  v := vc_ptr[i][o];
  for k : vc_t do
    if vc_eligible(i, o, v, e) then return v; endif;
    v := (v + 1) % VCS;
  endfor;
  return VCS;
end;

function unscheduled(i : port_t; o : port_t; v : vc_t) : 0..IBUF;
begin
  return voq[i][o][v].count - voq[i][o][v].sched;
end;

function input_cells(i : port_t) : 0..PORTS * VCS * IBUF;
var n : 0..PORTS * VCS * IBUF;
begin
  n := 0;
  for o : port_t do
    for v : vc_t do
      n := n + voq[i][o][v].count;
    endfor;
  endfor;
  return n;
end;

function vc_room_now(o : port_t; v : vc_t) : boolean;
var free_shared : -2 * MAXPKT..SHARED;
begin
  free_shared := SHARED;
  for w : vc_t do
    free_shared := free_shared - shared_use(used[o][w]);
  endfor;
  return unused_reserve(used[o][v]) + (free_shared > 0 ? free_shared : 0) >= MAXPKT;
end;

-- CYCLE HELPERS
procedure take_snapshot();
begin
  for i : port_t do
    for o : port_t do
      for v : vc_t do
        alias s : snap[i][o][v] do
          undefine s.first;
          s.count := unscheduled(i, o, v) > REQCELLS ? REQCELLS : unscheduled(i, o, v);
          for k : 0..REQCELLS-1 do
            if k < s.count then
              s.first[k] := voq[i][o][v].cell[voq[i][o][v].sched + k].first;
            endif;
          endfor;
        end;
      endfor;
    endfor;
  endfor;
end;

procedure clear_grants(var g : array [port_t] of grant_t);
begin
  for o : port_t do
    g[o].valid := false;
    undefine g[o].input;
    undefine g[o].vc;
    undefine g[o].checked;
    undefine g[o].masked;
    undefine g[o].stale;
  endfor;
end;

procedure idle_engine(var e : engine_t);
begin
  e.active := false;
  e.age := 0;
  for p : port_t do
    e.out_of[p] := false;
    e.out_new[p] := false;
    undefine e.in_out[p];
    undefine e.in_vc[p];
  endfor;
  clear_grants(e.grant);
end;

-- Dequeue at the issue of a match. The ibuf takes the head cell of the named VOQ.
procedure dequeue(i : port_t; o : port_t; v : vc_t);
var c : cell_t;
begin
  alias q : voq[i][o][v] do
    if q.sched = 0 then error "match names a VOQ with no claimed cell" endif;
    c := q.cell[0];
    if c.first & !c.admitted then error "first cell leaves without room" endif;
    for k : 0..IBUF-2 do
      if k + 1 < q.count then q.cell[k] := q.cell[k + 1]; endif;
    endfor;
    q.count := q.count - 1;
    undefine q.cell[q.count];
    q.sched := q.sched - 1;
  end;

  alias r : reasm[o][i][v] do
    if c.first then
      if r.left != 0 then error "first cell inside a reassembly" endif;
      if c.parity != r.parity then error "packets of a VOQ out of link order" endif;
      r.parity := !r.parity;
      r.left := c.size;
      r.size := c.size;
    else
      if r.left = 0 then error "continuation without a reassembly" endif;
    endif;
    r.left := r.left - 1;
    if r.left = 0 then
      done[o][v] := done[o][v] + r.size;
      undefine r.size;
    endif;
  end;
end;

-- Nothing of the output is left in the ibufs, the request registers or the engines, as after
-- its mask and the drain of the pipeline.
function output_drained(o : port_t) : boolean;
begin
  return (forall i : port_t do forall v : vc_t do
            voq[i][o][v].count = 0 & snap[i][o][v].count = 0 & reasm[o][i][v].left = 0
          endforall endforall) &
         (forall e : eng_t do
            !engine[e].grant[o].valid & !engine[e].out_of[o] & !engine[e].out_new[o]
          endforall);
end;

-- The free record registered at the input reaches the counts a cycle after it arrives. The
-- flush clears the counts of its output in the cycle after the command, and with them the
-- registered record, so records in those two cycles are dropped.
procedure clock_frees();
begin
  for o : port_t do
    if o = FLUSH_OUT & flush = FLUSH_BUSY then
      for v : vc_t do
        used[o][v] := 0;
        done[o][v] := 0;
      endfor;
      if FLUSH_CLEAR = 1 then
        free_q[o] := VCS;
      else
        free_q[o] := free_in[o];
      endif;
    else
      if free_q[o] < VCS then
        if used[o][free_q[o]] = 0 then error "admission count below zero" endif;
        used[o][free_q[o]] := used[o][free_q[o]] - 1;
      endif;
      free_q[o] := free_in[o];
    endif;
    free_in[o] := VCS;
  endfor;
  if flush = FLUSH_BUSY then
    flush := FLUSH_IDLE;
  elsif flush = FLUSH_COMMAND then
    flush := FLUSH_BUSY;
  endif;
end;

-- ENVIRONMENT
ruleset i : port_t; o : port_t; v : vc_t; s : size_t do
  rule "packet announced"
    phase = GRANT_CYCLE & input_cells(i) + s <= IBUF & (o != QUIET_OUT | (i = 0 & v = 0)) &
    offered[i] < (i = 0 ? OFFERED : OFFERED_OTHER) & (o != FLUSH_OUT | flush = FLUSH_IDLE)
  ==>
  begin
    offered[i] := offered[i] + 1;
    alias q : voq[i][o][v] do
      for k : slot_t do
        if k < s then
          q.cell[q.count + k].first := k = 0;
          q.cell[q.count + k].size := s;
          q.cell[q.count + k].parity := q.parity;
          q.cell[q.count + k].admitted := false;
        endif;
      endfor;
      q.count := q.count + s;
      q.parity := !q.parity;
    end;
  end;
end;

ruleset o : port_t; v : vc_t do
  rule "egress frees a cell"
    phase = GRANT_CYCLE & done[o][v] > 0 & free_in[o] = VCS
  ==>
  begin
    done[o][v] := done[o][v] - 1;
    free_in[o] := v;
  end;
end;

rule "flush command"
  flushes > 0 & flush = FLUSH_IDLE & output_drained(FLUSH_OUT)
==>
begin
  flush := FLUSH_COMMAND;
  flushes := flushes - 1;
end;

ruleset n : iter_t do
  rule "iteration count written"
    phase = GRANT_CYCLE & changes > 0 & n != iters
  ==>
  begin
    iters := n;
    changes := changes - 1;
  end;
end;

-- GRANT CYCLE
rule "grant cycle"
  phase = GRANT_CYCLE
==>
var rank : iter_t;
var pick : 0..VCS;
var i : port_t;
var found : boolean;
var first : boolean;
var position : 0..MAXITER;
begin
  for e : eng_t do
    if engine[e].active then
      rank := rank_of(e);
      for o : port_t do
        if !engine[e].out_of[o] then
          found := false;
          i := (grant_ptr[o] + search_offset(rank)) % PORTS;
          for k : port_t do
            if !found & isundefined(engine[e].in_out[i]) then
              pick := candidate(i, o, e);
              if pick < VCS then
                first := next_has_first(i, o, pick, claim_index(i, e));
                if CANDIDATE_RULE = 1 | !first | room_ok(o, pick, rank) then
                  found := true;
                  engine[e].grant[o].valid := true;
                  engine[e].grant[o].input := i;
                  engine[e].grant[o].vc := pick;
                  engine[e].grant[o].checked := first;
                endif;
              endif;
            endif;
            if !found then i := (i + 1) % PORTS; endif;
          endfor;
        endif;
      endfor;
    endif;
  endfor;

  -- The output match flops take the accepts the rows registered in the last accept cycle.
  -- A grant the arbiters made from the old flop is stale and masked as it leaves the output.
  for e : eng_t do
    for o : port_t do
      if engine[e].grant[o].valid then
        engine[e].grant[o].stale := MATCH_MASK = 1 & engine[e].out_new[o];
      endif;
      engine[e].out_of[o] := engine[e].out_of[o] | engine[e].out_new[o];
      engine[e].out_new[o] := false;
    endfor;
  endfor;

  -- claims beyond the unscheduled count are masked ahead of the accept arbiters
  for e : eng_t do
    for o : port_t do
      alias g : engine[e].grant[o] do
        if g.valid then
          position := 0;
          for f : eng_t do
            if f != e & engine[f].grant[o].valid & !engine[f].grant[o].stale then
              if engine[f].grant[o].input = g.input & engine[f].grant[o].vc = g.vc &
                 claims_before(g.input, f, e) then
                position := position + 1;
              endif;
            endif;
          endfor;
          g.masked := g.stale | (position >= snap[g.input][o][g.vc].count);
        endif;
      end;
    endfor;
  endfor;

  clock_frees();
  phase := ACCEPT_CYCLE;
end;

-- ACCEPT CYCLE
rule "accept cycle"
  phase = ACCEPT_CYCLE
==>
var chosen : array [eng_t] of 0..PORTS;
var order : array [eng_t] of eng_t;
var e : eng_t;
var o : port_t;
var v : vc_t;
var t : eng_t;
var found : boolean;
var taken : 0..IBUF;
var start : 0..MAXITER;
begin
  -- request registers for the next iteration, taken before this cycle's claims
  take_snapshot();
  for p : port_t do
    for w : vc_t do
      room_reg[p][w] := used[p][w];
    endfor;
    charged[p] := 0;
    for f : eng_t do
      if engine[f].grant[p].valid then
        if engine[f].grant[p].checked & (MASKED_CHARGE = 1 | !engine[f].grant[p].stale) then
          charged[p] := charged[p] + 1;
        endif;
      endif;
    endfor;
  endfor;

  for i : port_t do
    -- accept arbiters, one per engine
    for f : eng_t do
      chosen[f] := PORTS;
      if engine[f].active then
        found := false;
        o := (accept_ptr[i] + search_offset(rank_of(f))) % PORTS;
        for k : port_t do
          if !found then
            alias g : engine[f].grant[o] do
              if g.valid then
                if g.input = i & !g.masked then
                  found := true;
                  chosen[f] := o;
                endif;
              endif;
            end;
          endif;
          if !found then o := (o + 1) % PORTS; endif;
        endfor;
      endif;
    endfor;

    -- claim order at this input
    for f : eng_t do
      order[f] := f;
    endfor;
    for a : eng_t do
      for b : eng_t do
        if b + 1 < MAXITER then
          if engine[order[b]].active & engine[order[b + 1]].active then
            if claims_before(i, order[b + 1], order[b]) then
              t := order[b];
              order[b] := order[b + 1];
              order[b + 1] := t;
            endif;
          endif;
        endif;
      endfor;
    endfor;

    -- each accepted claim takes the next cell and is checked against it
    for k : eng_t do
      e := order[k];
      if chosen[e] < PORTS then
        o := chosen[e];
        v := engine[e].grant[o].vc;
        alias q : voq[i][o][v] do
          taken := q.sched;
          if taken < q.count then
            if !q.cell[taken].first | engine[e].grant[o].checked then
              if engine[e].out_of[o] | engine[e].out_new[o] | !isundefined(engine[e].in_out[i]) then
                error "match pairs an input or output twice"
              endif;
              q.sched := q.sched + 1;
              if q.cell[taken].first then
                q.cell[taken].admitted := true;
                used[o][v] := used[o][v] + q.cell[taken].size;
              endif;
              engine[e].out_new[o] := true;
              engine[e].in_out[i] := o;
              engine[e].in_vc[i] := v;
              if i = WATCH_IN & o = WATCH_OUT & v = WATCH_VC then claimed := true; endif;
              vc_ptr[i][o] := (v + 1) % VCS;
              if engine[e].age = 0 then
                grant_ptr[o] := (i + 1) % PORTS;
                accept_ptr[i] := (o + 1) % PORTS;
              endif;
            endif;
          endif;
        end;
      endif;
    endfor;
  endfor;

  for f : eng_t do
    clear_grants(engine[f].grant);
    if engine[f].active then engine[f].age := engine[f].age + 1; endif;
  endfor;

  -- issue
  if engine[0].active then
    for i : port_t do
      if !isundefined(engine[0].in_out[i]) then
        dequeue(i, engine[0].in_out[i], engine[0].in_vc[i]);
      endif;
    endfor;
  endif;

  -- shift and start; an empty match is started while an in-flight one issues at or after the new one
  for k : eng_t do
    if k + 1 < MAXITER then
      engine[k] := engine[k + 1];
    endif;
  endfor;
  idle_engine(engine[MAXITER - 1]);
  start := MAXITER;
  for k : eng_t do
    if engine[k].active & k >= iters_q - 1 then start := 0; endif;
  endfor;
  if start = MAXITER then
    if engine[iters_q - 1].active then error "two matches for one slot" endif;
    engine[iters_q - 1].active := true;
  endif;
  iters_q := iters;

  -- Parity only matters while packets of a VOQ are in flight. Resetting it when the VOQ and its
  -- reassembly are idle keeps equivalent states apart from their history.
  for i : port_t do
    for p : port_t do
      for w : vc_t do
        if voq[i][p][w].count = 0 & reasm[p][i][w].left = 0 then
          if voq[i][p][w].parity != reasm[p][i][w].parity then error "a packet of a VOQ went missing" endif;
          voq[i][p][w].parity := false;
          reasm[p][i][w].parity := false;
        endif;
      endfor;
    endfor;
  endfor;

  -- persistent request
  alias q : voq[WATCH_IN][WATCH_OUT][WATCH_VC] do
    if claimed then
      waited := 0;
    elsif q.count > q.sched & (!q.cell[q.sched].first | vc_room_now(WATCH_OUT, WATCH_VC)) then
      if waited = WAIT_BOUND then error "persistent request waits past the bound" endif;
      waited := waited + 1;
    else
      waited := 0;
    endif;
  end;
  claimed := false;

  clock_frees();
  phase := GRANT_CYCLE;
end;

-- RESET
-- One start state per iteration count from RESET_ITERS to MAXITER
ruleset n : RESET_ITERS..MAXITER do
startstate "reset"
begin
  phase := GRANT_CYCLE;
  for i : port_t do
    for o : port_t do
      for v : vc_t do
        voq[i][o][v].count := 0;
        voq[i][o][v].sched := 0;
        voq[i][o][v].parity := false;
        undefine voq[i][o][v].cell;
        snap[i][o][v].count := 0;
        undefine snap[i][o][v].first;
        reasm[o][i][v].left := 0;
        undefine reasm[o][i][v].size;
        reasm[o][i][v].parity := false;
      endfor;
      vc_ptr[i][o] := 0;
    endfor;
    grant_ptr[i] := 0;
    accept_ptr[i] := 0;
    for v : vc_t do
      used[i][v] := 0;
      room_reg[i][v] := 0;
      done[i][v] := 0;
    endfor;
    charged[i] := 0;
    offered[i] := 0;
    free_in[i] := VCS;
    free_q[i] := VCS;
  endfor;
  flush := FLUSH_IDLE;
  flushes := FLUSHES;
  for e : eng_t do
    idle_engine(engine[e]);
  endfor;
  iters := n;
  iters_q := iters;
  changes := ITER_CHANGES;
  waited := 0;
  claimed := false;
  engine[iters - 1].active := true;
end;
end;

-- OUTPUT SPACE
function reserved_not_arrived(o : port_t; v : vc_t) : 0..PORTS * IBUF;
var n : 0..PORTS * IBUF;
var admitted : boolean;
begin
  n := 0;
  for i : port_t do
    admitted := reasm[o][i][v].left > 0;
    for k : slot_t do
      if k < voq[i][o][v].count then
        if voq[i][o][v].cell[k].first then admitted := voq[i][o][v].cell[k].admitted; endif;
        if admitted then n := n + 1; endif;
      endif;
    endfor;
  endfor;
  return n;
end;

function in_reassembly(o : port_t; v : vc_t) : 0..PORTS * MAXPKT;
var n : 0..PORTS * MAXPKT;
begin
  n := 0;
  for i : port_t do
    if reasm[o][i][v].left > 0 then
      n := n + reasm[o][i][v].size - reasm[o][i][v].left;
    endif;
  endfor;
  return n;
end;

invariant "admission counts whole packets, partial packets and reservations"
  forall o : port_t do forall v : vc_t do
    used[o][v] = done[o][v] + in_reassembly(o, v) + reserved_not_arrived(o, v) +
      (free_in[o] = v ? 1 : 0) + (free_q[o] = v ? 1 : 0)
  endforall endforall;

invariant "no overbooked output"
  forall o : port_t do
    shared_use(used[o][0]) + shared_use(used[o][1]) <= SHARED
  endforall;

invariant "claimed cells belong to in-flight matches"
  forall i : port_t do forall o : port_t do forall v : vc_t do
    voq[i][o][v].sched <=
      (exists e : eng_t do engine[e].active & !isundefined(engine[e].in_out[i]) &
         engine[e].in_out[i] = o & engine[e].in_vc[i] = v endexists ? MAXITER : 0)
  endforall endforall endforall;
