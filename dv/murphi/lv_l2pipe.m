-- ===========================================================================
-- lv_l2pipe.m : L2 bank pipeline, cycle by cycle
-- ===========================================================================

-- ---------------------------------------------------------------------------
-- Sizes: one set, so every request collides on it
-- ---------------------------------------------------------------------------
const
  NW     : 1;       -- ways
  NL     : 2;       -- line addresses mapping to the set
  NS     : 2;       -- sectors per line
  NM     : 2;       -- miss entries (outstanding AXI reads)
  NE     : 2;       -- requesting engines
  NREQ   : 2;       -- requests per engine
  BYPASS : true;    -- tag writes forwarded to the compare stage

type
  way_t   : 0..NW-1;
  oway_t  : 0..NW;            -- NW: none
  line_t  : 0..NL-1;
  sec_t   : 0..NS-1;
  mshr_t  : 0..NM-1;
  omshr_t : 0..NM;            -- NM: none
  re_t    : 0..NE-1;
  ore_t   : 0..NE;            -- NE: no request this cycle
  rid_t   : 0..NREQ-1;
  cnt_t   : 0..NREQ;
  ver_t   : 0..1;

  op_kind_t : enum { OP_NONE, OP_READ, OP_INVAL, OP_RETRY };

  op_t : record
    kind   : op_kind_t;
    re     : re_t;
    rid    : rid_t;
    line   : line_t;
    sec    : sec_t;
  end;

  way_rec_t : record
    valid   : boolean;
    line    : line_t;
    svalid  : array [sec_t] of boolean;
    pending : array [sec_t] of boolean;
    data    : array [sec_t] of ver_t;
  end;

  tags_t : array [way_t] of way_rec_t;

  -- tag write carried by the W stage
  wr_t : record
    valid : boolean;
    way   : way_t;
    value : way_rec_t;
    flip  : boolean;              -- invalidation: the buffer is rewritten after it
  end;

  mshr_rec_t : record
    valid : boolean;
    way   : way_t;
    line  : line_t;
    mask  : array [sec_t] of boolean;
  end;

var
  tags      : tags_t;
  victim    : way_t;
  t_op      : op_t;                 -- tag read stage
  c_op      : op_t;                 -- compare stage
  c_snap    : tags_t;               -- tags as read by the T stage
  w_wr      : wr_t;                 -- tag write stage
  mshr      : array [mshr_t] of mshr_rec_t;
  parked    : array [re_t] of array [rid_t] of op_t;  -- requests waiting on a fill
  issued    : array [re_t] of cnt_t;
  answered  : array [re_t] of array [rid_t] of boolean;
  mem       : array [line_t] of array [sec_t] of ver_t;

-- ---------------------------------------------------------------------------
-- Helpers
-- ---------------------------------------------------------------------------
procedure clear_op(var o : op_t);
begin
  o.kind := OP_NONE;
  undefine o.re;
  undefine o.rid;
  undefine o.line;
  undefine o.sec;
end;

procedure answer(re_i : re_t; rid : rid_t; v : ver_t; l : line_t; s : sec_t);
begin
  assert !answered[re_i][rid] "request answered twice";
  assert v = mem[l][s] "hit returns stale data";
  answered[re_i][rid] := true;
end;

function other_re(e : re_t) : re_t;
begin
  if e = 0 then return 1; else return 0; endif;
end;

function line_busy(l : line_t) : boolean;
begin
  if t_op.kind = OP_READ & t_op.line = l then return true; endif;
  if c_op.kind = OP_READ & c_op.line = l then return true; endif;
  for e : re_t do
    for r : rid_t do
      if parked[e][r].kind = OP_READ & parked[e][r].line = l then return true; endif;
    endfor;
  endfor;
  for m : mshr_t do
    if mshr[m].valid & mshr[m].line = l then return true; endif;
  endfor;
  return false;
end;

function pipe_empty() : boolean;
begin
  return t_op.kind = OP_NONE & c_op.kind = OP_NONE & !w_wr.valid &
         forall e : re_t do forall r : rid_t do parked[e][r].kind = OP_NONE endforall endforall &
         forall m : mshr_t do !mshr[m].valid endforall;
end;

function any_pending(w : way_rec_t) : boolean;
begin
  return exists s : sec_t do w.pending[s] endexists;
end;

procedure reset_all();
begin
  for w : way_t do
    tags[w].valid := false;
    undefine tags[w].line;
    for s : sec_t do
      tags[w].svalid[s] := false;
      tags[w].pending[s] := false;
      undefine tags[w].data[s];
    endfor;
  endfor;
  victim := 0;
  clear_op(t_op);
  clear_op(c_op);
  undefine c_snap;
  w_wr.valid := false;
  w_wr.flip := false;
  undefine w_wr.way;
  undefine w_wr.value;
  for m : mshr_t do
    mshr[m].valid := false;
    undefine mshr[m].way;
    undefine mshr[m].line;
    undefine mshr[m].mask;
  endfor;
  for e : re_t do
    for r : rid_t do clear_op(parked[e][r]); endfor;
    issued[e] := 0;
    for r : rid_t do answered[e][r] := false; endfor;
  endfor;
  for l : line_t do
    for s : sec_t do mem[l][s] := 0; endfor;
  endfor;
end;

startstate "start"
begin
  reset_all();
end;

-- ---------------------------------------------------------------------------
-- One clock cycle
-- ---------------------------------------------------------------------------
-- Inputs of the cycle: a new request (engine, line, sector) or none, an
-- invalidation of one line, and the miss entry whose fill returns, or none.
ruleset in_re : ore_t; in_line : line_t; in_sec : sec_t; inval : boolean;
        fill : omshr_t do
rule "cycle"
  -- invalidation only of a line no request in flight touches
  (!inval | (in_re = NE & !line_busy(in_line))) &
  (in_re = NE | issued[in_re] < NREQ) &
  (fill = NM | mshr[fill].valid)
==>
var
  port_busy  : boolean;
  fill_done  : boolean;
  view       : tags_t;
  hit_way    : oway_t;
  alloc_way  : oway_t;
  free_m     : omshr_t;
  c_stall    : boolean;
  t_moves    : boolean;
  new_op     : op_t;
  next_w     : wr_t;
  need       : boolean;
  fl         : line_t;
  fw         : way_t;
begin
  port_busy := false;
  fill_done := false;
  next_w.valid := false;
  next_w.flip := false;
  undefine next_w.way;
  undefine next_w.value;

  -- W stage: the tag write of the previous compare
  if w_wr.valid then
    tags[w_wr.way] := w_wr.value;
    port_busy := true;
    if w_wr.flip then
      for s : sec_t do
        mem[w_wr.value.line][s] := 1 - mem[w_wr.value.line][s];
      endfor;
      undefine tags[w_wr.way].line;
    endif;
  endif;

  -- Fill: takes the tag port only when W left it free
  if fill != NM & !port_busy then
    fw := mshr[fill].way;
    fl := mshr[fill].line;
    assert tags[fw].valid & tags[fw].line = fl "fill lands in a reassigned way";
    for s : sec_t do
      if mshr[fill].mask[s] then
        tags[fw].svalid[s] := true;
        tags[fw].pending[s] := false;
        tags[fw].data[s] := mem[fl][s];
      endif;
    endfor;
    -- parked requests of the line retry from the T stage
    mshr[fill].valid := false;
    undefine mshr[fill].way;
    undefine mshr[fill].line;
    undefine mshr[fill].mask;
    port_busy := true;
    fill_done := true;
  endif;

  -- C stage
  c_stall := false;
  if c_op.kind != OP_NONE then
    if BYPASS then view := tags; else view := c_snap; endif;
    hit_way := NW;
    for w : way_t do
      if view[w].valid & view[w].line = c_op.line then hit_way := w; endif;
    endfor;

    if c_op.kind = OP_INVAL then
      if hit_way != NW then
        assert !any_pending(view[hit_way]) "invalidation of a line with a miss pending";
        next_w.valid := true;
        next_w.way := hit_way;
        next_w.value := view[hit_way];
        next_w.value.valid := false;
        next_w.flip := true;
        for s : sec_t do
          next_w.value.svalid[s] := false;
          undefine next_w.value.data[s];
        endfor;
      else
        -- the buffer is rewritten once its lines are gone
        for s : sec_t do mem[c_op.line][s] := 1 - mem[c_op.line][s]; endfor;
      endif;
      clear_op(c_op);

    elsif hit_way != NW & view[hit_way].svalid[c_op.sec] then
      answer(c_op.re, c_op.rid, view[hit_way].data[c_op.sec], c_op.line, c_op.sec);
      clear_op(c_op);

    elsif hit_way != NW & view[hit_way].pending[c_op.sec] then
      -- a second miss to a pending sector waits for the first
      parked[c_op.re][c_op.rid] := c_op;
      clear_op(c_op);

    else
      free_m := NM;
      for m : mshr_t do
        if !mshr[m].valid then free_m := m; endif;
      endfor;
      if hit_way != NW then
        alloc_way := hit_way;
      elsif !any_pending(view[victim]) then
        alloc_way := victim;
      else
        alloc_way := NW;
        for w : way_t do
          if !any_pending(view[w]) then alloc_way := w; endif;
        endfor;
      endif;
      if free_m = NM | alloc_way = NW | w_wr.valid then
        -- no miss entry, every way waits on a fill, or the port is taken
        c_stall := true;
      else
        assert !any_pending(view[alloc_way]) | hit_way = alloc_way "pending way evicted";
        next_w.valid := true;
        next_w.way := alloc_way;
        next_w.value := view[alloc_way];
        if hit_way = NW then
          next_w.value.valid := true;
          next_w.value.line := c_op.line;
          for s : sec_t do
            next_w.value.svalid[s] := false;
            next_w.value.pending[s] := false;
            undefine next_w.value.data[s];
          endfor;
          victim := (alloc_way + 1) % NW;
        endif;
        -- fetch every missing sector of the line in one burst
        mshr[free_m].valid := true;
        mshr[free_m].way := alloc_way;
        mshr[free_m].line := c_op.line;
        for s : sec_t do
          need := !next_w.value.svalid[s] & !next_w.value.pending[s];
          mshr[free_m].mask[s] := need;
          if need then next_w.value.pending[s] := true; endif;
        endfor;
        for m : mshr_t do
          if m != free_m & mshr[m].valid & mshr[m].line = c_op.line then
            for s : sec_t do
              assert !(mshr[m].mask[s] & mshr[free_m].mask[s]) "duplicate miss";
            endfor;
          endif;
        endfor;
        -- the request itself waits for its fill
        parked[c_op.re][c_op.rid] := c_op;
        clear_op(c_op);
      endif;
    endif;
  endif;

  -- T stage: reads the tags unless the port is taken or C is stalled
  t_moves := !port_busy & !c_stall;
  if t_moves & t_op.kind != OP_NONE then
    c_op := t_op;
    c_snap := tags;
    clear_op(t_op);
  endif;

  -- Entry: a fill wakes the parked requests, then a new request or an
  -- invalidation enters an empty T stage
  if fill_done then
    for e : re_t do
      for r : rid_t do
        if parked[e][r].kind = OP_READ & parked[e][r].line = fl then
          parked[e][r].kind := OP_RETRY;
        endif;
      endfor;
    endfor;
  endif;
  for e : re_t do
    for r : rid_t do
      if parked[e][r].kind = OP_RETRY & t_op.kind = OP_NONE then
        t_op := parked[e][r];
        t_op.kind := OP_READ;
        clear_op(parked[e][r]);
      endif;
    endfor;
  endfor;
  clear_op(new_op);
  if inval then
    new_op.kind := OP_INVAL;
    new_op.line := in_line;
    new_op.re := 0;
    new_op.rid := 0;
  elsif in_re != NE then
    new_op.kind := OP_READ;
    new_op.re := in_re;
    new_op.rid := issued[in_re];
    new_op.line := in_line;
    new_op.sec := in_sec;
  endif;
  if new_op.kind != OP_NONE & t_op.kind = OP_NONE then
    t_op := new_op;
    if new_op.kind = OP_READ then issued[in_re] := issued[in_re] + 1; endif;
  endif;

  w_wr := next_w;
end;
endruleset;

rule "all answered, start again"
  pipe_empty() &
  forall e : re_t do
    issued[e] = NREQ & forall r : rid_t do answered[e][r] endforall
  endforall
==>
begin
  reset_all();
end;

-- ---------------------------------------------------------------------------
-- Properties
-- ---------------------------------------------------------------------------
invariant "pending sectors have a miss entry"
  forall w : way_t do
    forall s : sec_t do
      (tags[w].valid & tags[w].pending[s]) ->
        exists m : mshr_t do
          mshr[m].valid & mshr[m].way = w & mshr[m].line = tags[w].line & mshr[m].mask[s]
        endexists
    endforall
  endforall;

invariant "valid sectors hold the current data"
  forall w : way_t do
    forall s : sec_t do
      (tags[w].valid & tags[w].svalid[s]) -> tags[w].data[s] = mem[tags[w].line][s]
    endforall
  endforall;

invariant "one way per line"
  forall w : way_t do
    forall v : way_t do
      (w != v & tags[w].valid & tags[v].valid) -> tags[w].line != tags[v].line
    endforall
  endforall;

cover "second miss waits on a pending sector"
  exists e : re_t do
    exists r : rid_t do
      parked[e][r].kind = OP_READ & parked[other_re(e)][r].kind = OP_READ &
      parked[e][r].line = parked[other_re(e)][r].line
    endexists
  endexists;

cover "eviction of a valid line"
  forall w : way_t do tags[w].valid endforall & c_op.kind = OP_READ;
