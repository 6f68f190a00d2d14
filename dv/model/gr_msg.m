-- Grimsby-RTR message model: link credits, announce, match, admission, reassembly, flush.

-- SIZES
const
  PORTS      : 2;
  PKTS       : 2;   -- most packets offered by one link partner
  MAXPKT     : 2;   -- largest packet in cells
  IBUF       : 2;   -- input buffer cells, one VC, all reserved
  OBUF       : 4;   -- output buffer cells, one VC, all reserved
  ANNDEPTH   : 3;   -- packets per VOQ in the scheduler request state
  LINKQ      : 1;
  ANNQ       : 1;
  DEQQ       : 1;
  XBARQ      : 1;   -- cells in flight from match to obuf, per output
  OFFERED    : 3;   -- packets offered by both partners together
  FAULTS     : 1;   -- link drops plus port disables per run

type
  port_t  : scalarset(PORTS);
  seq_t   : 0..PKTS-1;
  size_t  : 1..MAXPKT;
  cell_t  : 0..MAXPKT-1;
  icnt_t  : 0..IBUF;
  ocnt_t  : 0..OBUF;
  depth_t : 0..ANNDEPTH;

  -- GHOST STATE
  status_t : enum { G_UNSENT, G_LIVE, G_DELIVERED, G_DROPPED };
  loc_t    : enum { L_PARTNER, L_LINK, L_ASM, L_VOQ, L_XBAR, L_REASM, L_OQ };

  ghost_pkt_t : record
    status : status_t;
    dest   : port_t;
    size   : size_t;
    loc    : array [cell_t] of loc_t;
  end;

  -- MESSAGES
  cell_msg_t : record
    src  : port_t;
    seq  : seq_t;
    idx  : cell_t;
    size : size_t;
    dest : port_t;
  end;

  link_q_t : record
    count : 0..LINKQ;
    entry : array [0..LINKQ-1] of cell_msg_t;
  end;

  xbar_q_t : record
    count : 0..XBARQ;
    entry : array [0..XBARQ-1] of cell_msg_t;
  end;

  ann_msg_t : record
    out  : port_t;
    size : size_t;
  end;

  ann_q_t : record
    count : 0..ANNQ;
    entry : array [0..ANNQ-1] of ann_msg_t;
  end;

  deq_q_t : record
    count : 0..DEQQ;
    entry : array [0..DEQQ-1] of port_t;
  end;

  -- LINK PARTNER
  partner_t : record
    credits : icnt_t;
    next    : 0..PKTS;      -- next packet to start
    sent    : 0..MAXPKT;    -- cells of the current packet sent, 0 when idle
    dest    : port_t;
    size    : size_t;
  end;

  -- INPUT BUFFER
  voq_pkt_t : record
    seq  : seq_t;
    size : size_t;
    deq  : 0..MAXPKT;
  end;

  voq_t : record
    count     : 0..IBUF;
    announced : depth_t;
    entry     : array [0..IBUF-1] of voq_pkt_t;
  end;

  asm_t : record
    active : boolean;
    seq    : seq_t;
    cells  : 0..MAXPKT;
    dest   : port_t;
    size   : size_t;
  end;

  ibuf_t : record
    free        : icnt_t;
    outstanding : icnt_t;
    asm         : asm_t;
    voq         : array [port_t] of voq_t;
  end;

  -- SCHEDULER
  req_t : record
    count : depth_t;
    done  : 0..MAXPKT;      -- cells of the head packet already claimed
    size  : array [0..ANNDEPTH-1] of size_t;
  end;

  grant_t : record
    valid : boolean;
    input : port_t;
    first : boolean;
  end;

  -- OUTPUT BUFFER
  reasm_t : record
    active : boolean;
    seq    : seq_t;
    cells  : 0..MAXPKT;
    size   : size_t;
  end;

  oq_pkt_t : record
    src  : port_t;
    seq  : seq_t;
    size : size_t;
  end;

  obuf_t : record
    cells : ocnt_t;
    reasm : array [port_t] of reasm_t;
    count : 0..OBUF;
    queue : array [0..OBUF-1] of oq_pkt_t;
  end;

  disable_t : enum { D_ENABLED, D_DRAIN, D_FLUSHED };

var
  ghost       : array [port_t] of array [seq_t] of ghost_pkt_t;
  last_out    : array [port_t] of array [port_t] of -1..PKTS-1;  -- last delivered seq per input and output

  partner     : array [port_t] of partner_t;
  link_q      : array [port_t] of link_q_t;
  credit_q    : array [port_t] of icnt_t;
  link_up     : array [port_t] of boolean;
  ready       : array [port_t] of boolean;
  dstate      : array [port_t] of disable_t;

  ibuf        : array [port_t] of ibuf_t;
  ann_q       : array [port_t] of ann_q_t;

  req         : array [port_t] of array [port_t] of req_t;
  grant       : array [port_t] of grant_t;             -- per output, between grant and accept
  used        : array [port_t] of ocnt_t;              -- admission: occupied plus reserved
  masked      : array [port_t] of boolean;
  deq_q       : array [port_t] of deq_q_t;

  xbar_q      : array [port_t] of xbar_q_t;
  obuf        : array [port_t] of obuf_t;
  free_q      : array [port_t] of ocnt_t;

  faults_left : 0..FAULTS;

-- QUEUE HELPERS
procedure link_push(var q : link_q_t; m : cell_msg_t);
begin
  if q.count = LINKQ then error "link queue overflow" endif;
  q.entry[q.count] := m;
  q.count := q.count + 1;
end;

procedure link_pop(var q : link_q_t);
begin
  for k : 0..LINKQ-1 do
    if k + 1 < q.count then q.entry[k] := q.entry[k + 1]; endif;
  endfor;
  q.count := q.count - 1;
  undefine q.entry[q.count];
end;

procedure xbar_push(var q : xbar_q_t; m : cell_msg_t);
begin
  if q.count = XBARQ then error "crossbar stall" endif;
  q.entry[q.count] := m;
  q.count := q.count + 1;
end;

procedure xbar_pop(var q : xbar_q_t);
begin
  for k : 0..XBARQ-1 do
    if k + 1 < q.count then q.entry[k] := q.entry[k + 1]; endif;
  endfor;
  q.count := q.count - 1;
  undefine q.entry[q.count];
end;

procedure ann_pop(var q : ann_q_t);
begin
  for k : 0..ANNQ-1 do
    if k + 1 < q.count then q.entry[k] := q.entry[k + 1]; endif;
  endfor;
  q.count := q.count - 1;
  undefine q.entry[q.count];
end;

procedure deq_pop(var q : deq_q_t);
begin
  for k : 0..DEQQ-1 do
    if k + 1 < q.count then q.entry[k] := q.entry[k + 1]; endif;
  endfor;
  q.count := q.count - 1;
  undefine q.entry[q.count];
end;

procedure voq_pop(var v : voq_t);
begin
  for k : 0..IBUF-2 do
    if k + 1 < v.count then v.entry[k] := v.entry[k + 1]; endif;
  endfor;
  v.count := v.count - 1;
  undefine v.entry[v.count];
end;

procedure req_pop(var r : req_t);
begin
  for k : 0..ANNDEPTH-2 do
    if k + 1 < r.count then r.size[k] := r.size[k + 1]; endif;
  endfor;
  r.count := r.count - 1;
  undefine r.size[r.count];
  r.done := 0;
end;

procedure oq_pop(var b : obuf_t);
begin
  for k : 0..OBUF-2 do
    if k + 1 < b.count then b.queue[k] := b.queue[k + 1]; endif;
  endfor;
  b.count := b.count - 1;
  undefine b.queue[b.count];
end;

-- GHOST HELPERS
procedure ghost_drop(i : port_t; k : seq_t);
begin
  if ghost[i][k].status != G_LIVE then error "drop of a packet that is not live" endif;
  ghost[i][k].status := G_DROPPED;
  undefine ghost[i][k].dest;
  undefine ghost[i][k].size;
  undefine ghost[i][k].loc;
end;

procedure ghost_move(i : port_t; k : seq_t; c : cell_t; here : loc_t; there : loc_t);
begin
  if ghost[i][k].status != G_LIVE then error "cell of a packet that is not live" endif;
  if ghost[i][k].loc[c] != here then error "cell owned by another unit" endif;
  ghost[i][k].loc[c] := there;
end;

-- LINK DOWN
-- Both ends void credit state. Cells on the wire and the partial packet at either end are lost.
procedure take_link_down(p : port_t);
begin
  link_up[p] := false;

  for k : 0..LINKQ-1 do
    if k < link_q[p].count then
      if ghost[p][link_q[p].entry[k].seq].status = G_LIVE then
        ghost_drop(p, link_q[p].entry[k].seq);
      endif;
    endif;
  endfor;
  clear link_q[p];
  undefine link_q[p].entry;
  credit_q[p] := 0;

  partner[p].credits := 0;
  if partner[p].sent > 0 then
    if ghost[p][partner[p].next].status = G_LIVE then
      ghost_drop(p, partner[p].next);
    endif;
    partner[p].next := partner[p].next + 1;
    partner[p].sent := 0;
    undefine partner[p].dest;
    undefine partner[p].size;
  endif;

  ibuf[p].free := ibuf[p].free + ibuf[p].outstanding;
  ibuf[p].outstanding := 0;
  if ibuf[p].asm.active then
    ibuf[p].free := ibuf[p].free + ibuf[p].asm.cells;
    if ghost[p][ibuf[p].asm.seq].status = G_LIVE then
      ghost_drop(p, ibuf[p].asm.seq);
    endif;
    ibuf[p].asm.active := false;
    ibuf[p].asm.cells := 0;
    undefine ibuf[p].asm.seq;
    undefine ibuf[p].asm.dest;
    undefine ibuf[p].asm.size;
  endif;
end;

-- FLUSH
-- Drops every packet of one VOQ. Cells already sent sit in a reassembly context that the caller flushes.
procedure flush_voq(i : port_t; o : port_t);
begin
  for k : 0..IBUF-1 do
    if k < ibuf[i].voq[o].count then
      ibuf[i].free := ibuf[i].free + ibuf[i].voq[o].entry[k].size - ibuf[i].voq[o].entry[k].deq;
      if ghost[i][ibuf[i].voq[o].entry[k].seq].status = G_LIVE then
        ghost_drop(i, ibuf[i].voq[o].entry[k].seq);
      endif;
    endif;
  endfor;
  clear ibuf[i].voq[o];
  undefine ibuf[i].voq[o].entry;

  clear req[i][o];
  undefine req[i][o].size;
end;

-- Drops a partial packet at an output. Its full count goes back to admission, which covers
-- the cells that arrived and the reservation of those that never will.
procedure flush_reasm(o : port_t; i : port_t);
begin
  if obuf[o].reasm[i].active then
    obuf[o].cells := obuf[o].cells - obuf[o].reasm[i].cells;
    free_q[o] := free_q[o] + obuf[o].reasm[i].size;
    if ghost[i][obuf[o].reasm[i].seq].status = G_LIVE then
      ghost_drop(i, obuf[o].reasm[i].seq);
    endif;
    obuf[o].reasm[i].active := false;
    obuf[o].reasm[i].cells := 0;
    undefine obuf[o].reasm[i].seq;
    undefine obuf[o].reasm[i].size;
  endif;
end;

-- PREDICATES
function pipeline_drained(p : port_t) : boolean;
begin
  if ann_q[p].count > 0 | deq_q[p].count > 0 | xbar_q[p].count > 0 then return false; endif;
  for o : port_t do
    if grant[o].valid & (o = p | grant[o].input = p) then return false; endif;
  endfor;
  for i : port_t do
    for k : 0..ANNQ-1 do
      if k < ann_q[i].count then
        if ann_q[i].entry[k].out = p then return false; endif;
      endif;
    endfor;
    for k : 0..DEQQ-1 do
      if k < deq_q[i].count then
        if deq_q[i].entry[k] = p then return false; endif;
      endif;
    endfor;
  endfor;
  for o : port_t do
    for k : 0..XBARQ-1 do
      if k < xbar_q[o].count then
        if xbar_q[o].entry[k].src = p then return false; endif;
      endif;
    endfor;
  endfor;
  return true;
end;

function voq_cells(i : port_t) : 0..IBUF * 2;
var n : 0..IBUF * 2;
begin
  n := 0;
  for o : port_t do
    for k : 0..IBUF-1 do
      if k < ibuf[i].voq[o].count then
        n := n + ibuf[i].voq[o].entry[k].size - ibuf[i].voq[o].entry[k].deq;
      endif;
    endfor;
  endfor;
  return n;
end;

function ghost_cells_in_ibuf(i : port_t) : 0..PKTS * MAXPKT;
var n : 0..PKTS * MAXPKT;
begin
  n := 0;
  for k : seq_t do
    if ghost[i][k].status = G_LIVE then
      for c : cell_t do
        if c < ghost[i][k].size then
          if ghost[i][k].loc[c] = L_ASM | ghost[i][k].loc[c] = L_VOQ then n := n + 1; endif;
        endif;
      endfor;
    endif;
  endfor;
  return n;
end;

function ghost_cells_in_obuf(o : port_t) : 0..PORTS * PKTS * MAXPKT;
var n : 0..PORTS * PKTS * MAXPKT;
begin
  n := 0;
  for i : port_t do
    for k : seq_t do
      if ghost[i][k].status = G_LIVE then
        if ghost[i][k].dest = o then
          for c : cell_t do
            if c < ghost[i][k].size then
              if ghost[i][k].loc[c] = L_REASM | ghost[i][k].loc[c] = L_OQ then n := n + 1; endif;
            endif;
          endfor;
        endif;
      endif;
    endfor;
  endfor;
  return n;
end;

function claims_pending(i : port_t; o : port_t) : 0..DEQQ;
var n : 0..DEQQ;
begin
  n := 0;
  for k : 0..DEQQ-1 do
    if k < deq_q[i].count then
      if deq_q[i].entry[k] = o then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

-- Cells of admitted packets that have not reached the output, counted from the ibuf side.
function reserved_in_flight(o : port_t) : 0..PORTS * (IBUF + XBARQ);
var n : 0..PORTS * (IBUF + XBARQ);
var claimed : 0..DEQQ;
var left : 0..MAXPKT;
begin
  n := xbar_q[o].count;
  for i : port_t do
    claimed := claims_pending(i, o);
    for k : 0..IBUF-1 do
      if k < ibuf[i].voq[o].count then
        left := ibuf[i].voq[o].entry[k].size - ibuf[i].voq[o].entry[k].deq;
        if ibuf[i].voq[o].entry[k].deq > 0 | claimed > 0 then
          n := n + left;
        endif;
        if claimed >= left then claimed := claimed - left; else claimed := 0; endif;
      endif;
    endfor;
  endfor;
  return n;
end;

function announced_unclaimed(i : port_t; o : port_t) : -ANNQ..ANNDEPTH;
var n : -ANNQ..ANNDEPTH;
var claimed : 0..DEQQ;
var left : 0..MAXPKT;
begin
  n := 0;
  claimed := claims_pending(i, o);
  for k : 0..IBUF-1 do
    if k < ibuf[i].voq[o].announced then
      left := ibuf[i].voq[o].entry[k].size - ibuf[i].voq[o].entry[k].deq;
      if claimed >= left then
        claimed := claimed - left;
      else
        claimed := 0;
        n := n + 1;
      endif;
    endif;
  endfor;
  for k : 0..ANNQ-1 do
    if k < ann_q[i].count then
      if ann_q[i].entry[k].out = o then n := n - 1; endif;
    endif;
  endfor;
  return n;
end;

function to_output(o : port_t) : 0..PORTS * DEQQ + XBARQ;
var n : 0..PORTS * DEQQ + XBARQ;
begin
  n := xbar_q[o].count;
  for i : port_t do
    n := n + claims_pending(i, o);
  endfor;
  return n;
end;

function started() : 0..PORTS * PKTS;
var n : 0..PORTS * PKTS;
begin
  n := 0;
  for i : port_t do
    n := n + partner[i].next;
    if partner[i].sent > 0 then n := n + 1; endif;
  endfor;
  return n;
end;

function all_finished() : boolean;
begin
  return started() = OFFERED &
    forall i : port_t do forall k : seq_t do
      ghost[i][k].status != G_LIVE
    endforall endforall;
end;

-- LINK PARTNER
ruleset i : port_t; d : port_t; s : size_t do
  rule "partner starts a packet"
    link_up[i] & partner[i].credits > 0 & partner[i].sent = 0 & partner[i].next < PKTS &
    started() < OFFERED & link_q[i].count < LINKQ
  ==>
  var m : cell_msg_t;
  begin
    ghost[i][partner[i].next].status := G_LIVE;
    ghost[i][partner[i].next].dest := d;
    ghost[i][partner[i].next].size := s;
    for c : cell_t do
      if c < s then ghost[i][partner[i].next].loc[c] := L_PARTNER; endif;
    endfor;

    m.src := i;
    m.seq := partner[i].next;
    m.idx := 0;
    m.size := s;
    m.dest := d;
    ghost_move(i, m.seq, 0, L_PARTNER, L_LINK);
    link_push(link_q[i], m);
    partner[i].credits := partner[i].credits - 1;

    if s = 1 then
      partner[i].next := partner[i].next + 1;
    else
      partner[i].sent := 1;
      partner[i].dest := d;
      partner[i].size := s;
    endif;
  end;
end;

ruleset i : port_t do
  rule "partner continues a packet"
    link_up[i] & partner[i].credits > 0 & partner[i].sent > 0 & link_q[i].count < LINKQ
  ==>
  var m : cell_msg_t;
  begin
    m.src := i;
    m.seq := partner[i].next;
    m.idx := partner[i].sent;
    m.size := partner[i].size;
    m.dest := partner[i].dest;
    ghost_move(i, m.seq, m.idx, L_PARTNER, L_LINK);
    link_push(link_q[i], m);
    partner[i].credits := partner[i].credits - 1;

    partner[i].sent := partner[i].sent + 1;
    if partner[i].sent = partner[i].size then
      partner[i].next := partner[i].next + 1;
      partner[i].sent := 0;
      undefine partner[i].dest;
      undefine partner[i].size;
    endif;
  end;

  rule "partner takes credits"
    credit_q[i] > 0
  ==>
  begin
    if !link_up[i] then error "credit on a link that is down" endif;
    partner[i].credits := partner[i].credits + credit_q[i];
    credit_q[i] := 0;
  end;

  -- LINK STATE
  rule "link drops"
    link_up[i] & faults_left > 0
  ==>
  begin
    faults_left := faults_left - 1;
    take_link_down(i);
  end;

  rule "link comes up"
    !link_up[i] & ready[i]
  ==>
  begin
    link_up[i] := true;
  end;

  -- INPUT BUFFER
  -- One VC holds the whole buffer, so every free cell is granted in one credit return.
  rule "ibuf grants credits"
    link_up[i] & ready[i] & ibuf[i].free > 0
  ==>
  begin
    ibuf[i].outstanding := ibuf[i].outstanding + ibuf[i].free;
    credit_q[i] := credit_q[i] + ibuf[i].free;
    ibuf[i].free := 0;
  end;

  rule "ibuf takes a cell"
    link_q[i].count > 0
  ==>
  var m : cell_msg_t;
  begin
    m := link_q[i].entry[0];
    link_pop(link_q[i]);
    if ibuf[i].outstanding = 0 then error "cell without credit" endif;
    ibuf[i].outstanding := ibuf[i].outstanding - 1;

    if m.idx = 0 then
      if ibuf[i].asm.active then error "first cell inside a packet" endif;
      ibuf[i].asm.active := true;
      ibuf[i].asm.seq := m.seq;
      ibuf[i].asm.cells := 0;
      ibuf[i].asm.dest := m.dest;
      ibuf[i].asm.size := m.size;
    else
      if !ibuf[i].asm.active then error "continuation without a first cell" endif;
      if ibuf[i].asm.seq != m.seq | ibuf[i].asm.cells != m.idx then error "cell out of order on the link" endif;
    endif;
    ghost_move(i, m.seq, m.idx, L_LINK, L_ASM);
    ibuf[i].asm.cells := ibuf[i].asm.cells + 1;

    if ibuf[i].asm.cells = ibuf[i].asm.size then
      if ready[m.dest] then
        alias v : ibuf[i].voq[m.dest] do
          v.entry[v.count].seq := m.seq;
          v.entry[v.count].size := m.size;
          v.entry[v.count].deq := 0;
          v.count := v.count + 1;
        end;
        for c : cell_t do
          if c < m.size then ghost_move(i, m.seq, c, L_ASM, L_VOQ); endif;
        endfor;
      else
        ibuf[i].free := ibuf[i].free + m.size;
        ghost_drop(i, m.seq);
      endif;
      ibuf[i].asm.active := false;
      ibuf[i].asm.cells := 0;
      undefine ibuf[i].asm.seq;
      undefine ibuf[i].asm.dest;
      undefine ibuf[i].asm.size;
    endif;
  end;
end;

ruleset i : port_t; o : port_t do
  -- A packet holds its request slot from its announce until its last cell is dequeued.
  rule "ibuf announces a packet"
    !masked[i] & !masked[o] & ibuf[i].voq[o].announced < ibuf[i].voq[o].count &
    ibuf[i].voq[o].announced < ANNDEPTH & ann_q[i].count < ANNQ
  ==>
  begin
    ann_q[i].entry[ann_q[i].count].out := o;
    ann_q[i].entry[ann_q[i].count].size := ibuf[i].voq[o].entry[ibuf[i].voq[o].announced].size;
    ann_q[i].count := ann_q[i].count + 1;
    ibuf[i].voq[o].announced := ibuf[i].voq[o].announced + 1;
  end;
end;

-- SCHEDULER
ruleset i : port_t do
  rule "scheduler takes an announce"
    ann_q[i].count > 0
  ==>
  var a : ann_msg_t;
  begin
    a := ann_q[i].entry[0];
    ann_pop(ann_q[i]);
    alias r : req[i][a.out] do
      if r.count = ANNDEPTH then error "announce to a full request state" endif;
      r.size[r.count] := a.size;
      r.count := r.count + 1;
    end;
  end;
end;

ruleset i : port_t; o : port_t do
  rule "output grants"
    !grant[o].valid & !masked[i] & !masked[o] & req[i][o].count > 0 &
    (req[i][o].done > 0 | used[o] + MAXPKT <= OBUF)
  ==>
  begin
    grant[o].valid := true;
    grant[o].input := i;
    grant[o].first := req[i][o].done = 0;
    if grant[o].first then
      used[o] := used[o] + MAXPKT;
    endif;
  end;

  -- The input takes exactly one cell and swaps the largest-packet hold for the packet's count.
  -- The obuf takes a cell every slot, so no more than XBARQ cells are ever in flight to it.
  rule "input accepts"
    grant[o].valid & grant[o].input = i & deq_q[i].count < DEQQ & to_output(o) < XBARQ
  ==>
  begin
    alias r : req[i][o] do
      if r.count = 0 then error "accept of an empty request" endif;
      if grant[o].first != (r.done = 0) then error "grant does not match the request" endif;
      if grant[o].first then
        used[o] := used[o] - MAXPKT + r.size[0];
      endif;
      r.done := r.done + 1;
      if r.done = r.size[0] then req_pop(r); endif;
    end;
    deq_q[i].entry[deq_q[i].count] := o;
    deq_q[i].count := deq_q[i].count + 1;
    grant[o].valid := false;
    undefine grant[o].input;
    undefine grant[o].first;
  end;

  rule "input declines"
    grant[o].valid & grant[o].input = i
  ==>
  begin
    if grant[o].first then
      used[o] := used[o] - MAXPKT;
    endif;
    grant[o].valid := false;
    undefine grant[o].input;
    undefine grant[o].first;
  end;
end;

ruleset o : port_t do
  rule "scheduler takes freed cells"
    free_q[o] > 0
  ==>
  begin
    if used[o] < free_q[o] then error "free of cells never admitted" endif;
    used[o] := used[o] - free_q[o];
    free_q[o] := 0;
  end;
end;

-- DEQUEUE
ruleset i : port_t do
  rule "ibuf dequeues"
    deq_q[i].count > 0
  ==>
  var o : port_t;
  var m : cell_msg_t;
  begin
    o := deq_q[i].entry[0];
    deq_pop(deq_q[i]);
    alias v : ibuf[i].voq[o] do
      if v.count = 0 then error "dequeue of an empty VOQ" endif;
      m.src := i;
      m.seq := v.entry[0].seq;
      m.idx := v.entry[0].deq;
      m.size := v.entry[0].size;
      m.dest := o;
      ghost_move(i, m.seq, m.idx, L_VOQ, L_XBAR);
      xbar_push(xbar_q[o], m);
      ibuf[i].free := ibuf[i].free + 1;
      v.entry[0].deq := v.entry[0].deq + 1;
      if v.entry[0].deq = v.entry[0].size then
        voq_pop(v);
        if v.announced = 0 then error "dequeue of a packet never announced" endif;
        v.announced := v.announced - 1;
      endif;
    end;
  end;
end;

-- OUTPUT BUFFER
ruleset o : port_t do
  rule "obuf takes a cell"
    xbar_q[o].count > 0
  ==>
  var m : cell_msg_t;
  begin
    m := xbar_q[o].entry[0];
    xbar_pop(xbar_q[o]);
    if obuf[o].cells = OBUF then error "obuf overflow" endif;
    obuf[o].cells := obuf[o].cells + 1;

    alias c : obuf[o].reasm[m.src] do
      if m.idx = 0 then
        if c.active then error "first cell inside a reassembly" endif;
        c.active := true;
        c.seq := m.seq;
        c.cells := 0;
        c.size := m.size;
      else
        if !c.active then error "continuation without a reassembly" endif;
        if c.seq != m.seq | c.cells != m.idx then error "cell out of VOQ order" endif;
      endif;
      ghost_move(m.src, m.seq, m.idx, L_XBAR, L_REASM);
      c.cells := c.cells + 1;

      if c.cells = c.size then
        if obuf[o].count = OBUF then error "packet queue overflow" endif;
        obuf[o].queue[obuf[o].count].src := m.src;
        obuf[o].queue[obuf[o].count].seq := m.seq;
        obuf[o].queue[obuf[o].count].size := m.size;
        obuf[o].count := obuf[o].count + 1;
        for k : cell_t do
          if k < m.size then ghost_move(m.src, m.seq, k, L_REASM, L_OQ); endif;
        endfor;
        c.active := false;
        c.cells := 0;
        undefine c.seq;
        undefine c.size;
      endif;
    end;
  end;

  -- EGRESS
  rule "egress sends a packet"
    obuf[o].count > 0 & ready[o]
  ==>
  var p : oq_pkt_t;
  begin
    p := obuf[o].queue[0];
    oq_pop(obuf[o]);
    alias g : ghost[p.src][p.seq] do
      if g.status != G_LIVE then error "packet delivered twice or after a drop" endif;
      if g.dest != o then error "packet at the wrong output" endif;
      if g.size != p.size then error "packet length changed" endif;
      for c : cell_t do
        if c < g.size then
          if g.loc[c] != L_OQ then error "packet sent incomplete" endif;
        endif;
      endfor;
      g.status := G_DELIVERED;
      undefine g.dest;
      undefine g.size;
      undefine g.loc;
    end;
    if last_out[p.src][o] >= p.seq then error "packets out of order" endif;
    last_out[p.src][o] := p.seq;
    obuf[o].cells := obuf[o].cells - p.size;
    free_q[o] := free_q[o] + p.size;
  end;
end;

-- PORT DISABLE
ruleset p : port_t do
  rule "port disable starts"
    dstate[p] = D_ENABLED & faults_left > 0
  ==>
  begin
    faults_left := faults_left - 1;
    ready[p] := false;
    masked[p] := true;
    dstate[p] := D_DRAIN;
    if link_up[p] then take_link_down(p); endif;
  end;

  rule "port flush"
    dstate[p] = D_DRAIN & pipeline_drained(p)
  ==>
  begin
    -- queues to p at every input and all of input p
    for i : port_t do
      flush_voq(i, p);
      flush_voq(p, i);
    endfor;

    -- obuf p whole, and partial packets from p at every output
    for k : 0..OBUF-1 do
      if k < obuf[p].count then
        obuf[p].cells := obuf[p].cells - obuf[p].queue[k].size;
        free_q[p] := free_q[p] + obuf[p].queue[k].size;
        ghost_drop(obuf[p].queue[k].src, obuf[p].queue[k].seq);
      endif;
    endfor;
    obuf[p].count := 0;
    undefine obuf[p].queue;
    for i : port_t do
      flush_reasm(p, i);
      flush_reasm(i, p);
    endfor;

    dstate[p] := D_FLUSHED;
  end;

  rule "port enable"
    dstate[p] = D_FLUSHED
  ==>
  begin
    ready[p] := true;
    masked[p] := false;
    dstate[p] := D_ENABLED;
  end;
end;

rule "all packets finished"
  all_finished()
==>
begin
end;

-- RESET
startstate
begin
  for i : port_t do
    for k : seq_t do
      ghost[i][k].status := G_UNSENT;
      undefine ghost[i][k].dest;
      undefine ghost[i][k].size;
      undefine ghost[i][k].loc;
    endfor;
    for o : port_t do
      last_out[i][o] := -1;
      clear req[i][o];
      undefine req[i][o].size;
    endfor;

    partner[i].credits := 0;
    partner[i].next := 0;
    partner[i].sent := 0;
    undefine partner[i].dest;
    undefine partner[i].size;
    clear link_q[i];
    undefine link_q[i].entry;
    credit_q[i] := 0;
    link_up[i] := false;
    ready[i] := true;
    dstate[i] := D_ENABLED;

    ibuf[i].free := IBUF;
    ibuf[i].outstanding := 0;
    ibuf[i].asm.active := false;
    ibuf[i].asm.cells := 0;
    undefine ibuf[i].asm.seq;
    undefine ibuf[i].asm.dest;
    undefine ibuf[i].asm.size;
    for o : port_t do
      clear ibuf[i].voq[o];
      undefine ibuf[i].voq[o].entry;
    endfor;
    clear ann_q[i];
    undefine ann_q[i].entry;

    grant[i].valid := false;
    undefine grant[i].input;
    undefine grant[i].first;
    used[i] := 0;
    masked[i] := false;
    clear deq_q[i];
    undefine deq_q[i].entry;

    clear xbar_q[i];
    undefine xbar_q[i].entry;
    obuf[i].cells := 0;
    obuf[i].count := 0;
    undefine obuf[i].queue;
    for s : port_t do
      obuf[i].reasm[s].active := false;
      obuf[i].reasm[s].cells := 0;
      undefine obuf[i].reasm[s].seq;
      undefine obuf[i].reasm[s].size;
    endfor;
    free_q[i] := 0;
  endfor;
  faults_left := FAULTS;
end;

-- INPUT BUFFER ACCOUNTING
invariant "ibuf cells add up to capacity"
  forall i : port_t do
    ibuf[i].free + ibuf[i].outstanding + ibuf[i].asm.cells + voq_cells(i) = IBUF
  endforall;

invariant "ibuf holds exactly the cells the ghost places there"
  forall i : port_t do
    ibuf[i].asm.cells + voq_cells(i) = ghost_cells_in_ibuf(i)
  endforall;

invariant "credits held, in flight and spent add up to the grant"
  forall i : port_t do
    ibuf[i].outstanding = partner[i].credits + credit_q[i] + link_q[i].count &
    (!link_up[i] -> ibuf[i].outstanding = 0)
  endforall;

-- OUTPUT BUFFER ACCOUNTING
invariant "obuf holds exactly the cells the ghost places there"
  forall o : port_t do
    obuf[o].cells = ghost_cells_in_obuf(o)
  endforall;

invariant "admission counts occupied, reserved and freed-unreported cells"
  forall o : port_t do
    used[o] = obuf[o].cells + reserved_in_flight(o) + free_q[o] +
              (grant[o].valid ? (grant[o].first ? MAXPKT : 0) : 0)
  endforall;

-- REQUEST STATE
invariant "request state lists exactly the announced unscheduled packets"
  forall i : port_t do forall o : port_t do
    req[i][o].count = announced_unclaimed(i, o)
  endforall endforall;

-- PROGRESS
liveness "every packet is delivered or dropped"
  all_finished();
