-- ===========================================================================
-- lv_fp.m : frame-parallel progress, fence and invalidation messages
-- ===========================================================================

-- ---------------------------------------------------------------------------
-- Sizes
-- ---------------------------------------------------------------------------
const
  NP  : 3;      -- pictures in decode order
  NB  : 3;      -- buffer slots
  NR  : 2;      -- tile rows per picture
  NE  : 2;      -- reconstruction engines
  TH  : 0;      -- RWS threshold in rows

type
  pic_t   : 0..NP-1;
  opic_t  : 0..NP;            -- NP: no picture
  buf_t   : 0..NB-1;
  row_t   : 0..NR-1;
  cnt_t   : 0..NR;
  re_t    : 0..NE-1;
  mask_t  : 0..7;             -- reference set over the NB slots

  re_phase_t : enum { RE_IDLE, RE_HOLD, RE_INVAL, RE_RUN, RE_DRAIN };

  re_rec_t : record
    phase     : re_phase_t;
    pic       : opic_t;
    row       : cnt_t;                      -- next row to decode
    issued    : array [row_t] of boolean;   -- write issued
    landed    : array [row_t] of boolean;   -- write accepted by memory
    acked     : array [row_t] of boolean;   -- write response returned
    progress  : cnt_t;                      -- published rows
    fence_act : boolean;
    fenced    : array [buf_t] of boolean;
    aborting  : boolean;
    rec_stall : boolean;                    -- waiting on its record ring
    stalled   : boolean;                    -- one ring stall per picture
  end;

  -- messages in flight
  msg_t : record
    clear_pending : array [re_t] of boolean;    -- fence_clear to an engine
    inval_pending : array [re_t] of boolean;    -- L2 invalidation request
    inval_buf     : array [re_t] of buf_t;
  end;

var
  -- host queue and admission state
  sync_mode   : boolean;
  next_adm    : opic_t;
  next_disp   : opic_t;
  out_buf     : array [pic_t] of buf_t;
  refs        : array [pic_t] of array [buf_t] of boolean;
  expect_ver  : array [pic_t] of array [buf_t] of opic_t;
  writer      : array [buf_t] of opic_t;      -- latest admitted writer
  finished    : array [pic_t] of boolean;
  pair_rws    : boolean;                      -- RWS on the running sync pair
  pair_busy   : boolean;                      -- a sync pair is running

  -- engines, memory, L2 and messages
  re          : array [re_t] of re_rec_t;
  mem_ver     : array [buf_t] of array [row_t] of opic_t;
  l2_valid    : array [buf_t] of array [row_t] of boolean;
  l2_ver      : array [buf_t] of array [row_t] of opic_t;
  msg         : msg_t;

-- ---------------------------------------------------------------------------
-- Helpers
-- ---------------------------------------------------------------------------
function other(e : re_t) : re_t;
begin
  if e = 0 then return 1; else return 0; endif;
end;

function bit(m : mask_t; b : buf_t) : boolean;
var v : 0..7;
begin
  v := m;
  for i : buf_t do
    if i = b then return (v % 2) = 1; endif;
    v := v / 2;
  endfor;
  return false;
end;

-- The picture an engine holds from dispatch to completion.
function holds(e : re_t) : opic_t;
begin
  if re[e].phase = RE_IDLE then return NP; else return re[e].pic; endif;
end;

-- Buffer rule: hold a picture whose output an earlier picture on the other
-- engine reads or writes. A later picture never holds an earlier one, or two
-- pictures with one output buffer would hold each other.
function must_hold(e : re_t) : boolean;
var q : opic_t;
begin
  q := holds(other(e));
  if q = NP then return false; endif;
  if q > re[e].pic then return false; endif;
  return refs[q][out_buf[re[e].pic]] | out_buf[q] = out_buf[re[e].pic];
end;

function clamp_row(r : cnt_t) : row_t;
begin
  if r >= NR then return NR-1; else return r; endif;
end;

-- A read of buffer b, row r by engine e: the fence lets it through.
function fence_ok(e : re_t; b : buf_t; r : row_t) : boolean;
begin
  if re[e].fence_act & re[e].fenced[b] then
    return re[other(e)].progress > r;
  endif;
  return true;
end;

-- RWS blocks the engine that is ahead, unless the slower one is stalled
-- by anything but its own L2 grants.
function rws_blocked(e : re_t) : boolean;
var o : re_t;
begin
  o := other(e);
  if !pair_rws then return false; endif;
  if re[o].phase != RE_RUN then return false; endif;
  if re[o].rec_stall then return false; endif;
  return re[e].row > re[o].row + TH;
end;

procedure clear_engine(e : re_t);
begin
  re[e].phase := RE_IDLE;
  undefine re[e].pic;
  re[e].row := 0;
  for r : row_t do
    re[e].issued[r] := false;
    re[e].landed[r] := false;
    re[e].acked[r] := false;
  endfor;
  re[e].fence_act := false;
  for b : buf_t do re[e].fenced[b] := false; endfor;
  re[e].aborting := false;
  re[e].rec_stall := false;
  re[e].stalled := false;
end;

-- Progress restarts when the engine takes the picture, not when the
-- picture starts: a fence resolved during the hold must not see the rows of
-- the engine's previous picture.
procedure dispatch(e : re_t; p : pic_t);
begin
  re[e].phase := RE_HOLD;
  re[e].pic := p;
  re[e].progress := 0;
end;

-- ---------------------------------------------------------------------------
-- Start state
-- ---------------------------------------------------------------------------
ruleset s : boolean do
startstate "start"
begin
  sync_mode := s;
  next_adm := 0;
  next_disp := 0;
  for p : pic_t do
    undefine out_buf[p];
    for b : buf_t do
      refs[p][b] := false;
      undefine expect_ver[p][b];
    endfor;
    finished[p] := false;
  endfor;
  for b : buf_t do
    writer[b] := NP;
    for r : row_t do
      mem_ver[b][r] := NP;
      l2_valid[b][r] := false;
      undefine l2_ver[b][r];
    endfor;
  endfor;
  pair_rws := false;
  pair_busy := false;
  for e : re_t do
    clear_engine(e);
    re[e].progress := 0;
    msg.clear_pending[e] := false;
    msg.inval_pending[e] := false;
    undefine msg.inval_buf[e];
  endfor;
end;
endruleset;

-- ---------------------------------------------------------------------------
-- Admission: references only to buffers written earlier, never the output
-- ---------------------------------------------------------------------------
ruleset o : buf_t; m : mask_t do
rule "admit"
  next_adm < NP & !bit(m, o) &
  forall b : buf_t do bit(m, b) -> writer[b] != NP endforall
==>
var p : pic_t;
begin
  p := next_adm;
  out_buf[p] := o;
  for b : buf_t do
    refs[p][b] := bit(m, b);
    if bit(m, b) then expect_ver[p][b] := writer[b]; endif;
  endfor;
  writer[o] := p;
  next_adm := next_adm + 1;
end;
endruleset;

-- ---------------------------------------------------------------------------
-- Dispatch in admission order
-- ---------------------------------------------------------------------------
ruleset e : re_t do
rule "dispatch async"
  !sync_mode & next_disp < next_adm & re[e].phase = RE_IDLE &
  !msg.clear_pending[other(e)] & !msg.clear_pending[e]
==>
begin
  dispatch(e, next_disp);
  next_disp := next_disp + 1;
end;
endruleset;

rule "dispatch sync pair"
  sync_mode & !pair_busy & next_disp + 1 < next_adm &
  re[0].phase = RE_IDLE & re[1].phase = RE_IDLE &
  !msg.clear_pending[0] & !msg.clear_pending[1]
==>
var p : pic_t;
begin
  p := next_disp;
  dispatch(0, p);
  -- The second picture goes with the first unless the buffer rule holds it.
  if !(refs[p][out_buf[p+1]] | out_buf[p] = out_buf[p+1]) then
    dispatch(1, p+1);
    next_disp := next_disp + 2;
    pair_rws := !refs[p+1][out_buf[p]] & !refs[p][out_buf[p+1]];
  else
    next_disp := next_disp + 1;
    pair_rws := false;
  endif;
  pair_busy := true;
end;

rule "dispatch sync single"
  sync_mode & !pair_busy & next_disp + 1 = next_adm & next_adm = NP &
  re[0].phase = RE_IDLE & re[1].phase = RE_IDLE &
  !msg.clear_pending[0] & !msg.clear_pending[1]
==>
begin
  dispatch(0, next_disp);
  next_disp := next_disp + 1;
  pair_rws := false;
  pair_busy := true;
end;

-- ---------------------------------------------------------------------------
-- Buffer rule, L2 invalidation and start with fence resolution
-- ---------------------------------------------------------------------------
ruleset e : re_t do
rule "release hold"
  re[e].phase = RE_HOLD & !must_hold(e)
==>
begin
  re[e].phase := RE_INVAL;
  msg.inval_pending[e] := true;
  msg.inval_buf[e] := out_buf[re[e].pic];
end;

rule "L2 invalidates"
  msg.inval_pending[e]
==>
begin
  for r : row_t do
    l2_valid[msg.inval_buf[e]][r] := false;
    undefine l2_ver[msg.inval_buf[e]][r];
  endfor;
  msg.inval_pending[e] := false;
  undefine msg.inval_buf[e];
end;

rule "start"
  re[e].phase = RE_INVAL & !msg.inval_pending[e]
==>
var q : opic_t;
begin
  q := holds(other(e));
  re[e].phase := RE_RUN;
  re[e].fence_act := false;
  -- Only an earlier picture can be fenced on. A later picture held on the
  -- other engine may already own a slot this picture still reads.
  for b : buf_t do
    re[e].fenced[b] := q != NP & q < re[e].pic & refs[re[e].pic][b] & out_buf[q] = b;
    if re[e].fenced[b] then re[e].fence_act := true; endif;
  endfor;
end;
endruleset;

-- ---------------------------------------------------------------------------
-- Decoding: read every reference row the MB row needs, then write it
-- ---------------------------------------------------------------------------
ruleset e : re_t do
rule "decode row"
  re[e].phase = RE_RUN & re[e].row < NR & !re[e].rec_stall &
  (re[e].aborting |
   (!rws_blocked(e) &
    forall b : buf_t do
      refs[re[e].pic][b] ->
        (fence_ok(e, b, re[e].row) & fence_ok(e, b, clamp_row(re[e].row + 1)))
    endforall))
==>
var p : pic_t; r : row_t; rr : row_t; v : opic_t;
begin
  p := re[e].pic;
  r := re[e].row;
  if !re[e].aborting then
    for b : buf_t do
      if refs[p][b] then
        for k : 0..1 do
          rr := clamp_row(r + k);
          if l2_valid[b][rr] then
            v := l2_ver[b][rr];
          else
            v := mem_ver[b][rr];
            l2_valid[b][rr] := true;
            l2_ver[b][rr] := v;
          endif;
          assert v = expect_ver[p][b] "reference read returns the wrong picture";
        endfor;
      endif;
    endfor;
  endif;
  re[e].issued[r] := true;
  re[e].row := re[e].row + 1;
end;

rule "record ring stall"
  re[e].phase = RE_RUN & !re[e].stalled & re[e].row < NR
==>
begin
  re[e].rec_stall := true;
  re[e].stalled := true;
end;

rule "record ring refill"
  re[e].rec_stall
==>
begin
  re[e].rec_stall := false;
end;

rule "watchdog abort"
  re[e].phase = RE_RUN & !re[e].aborting & re[e].row < NR
==>
begin
  re[e].aborting := true;
end;

ruleset r : row_t do
rule "memory accepts write"
  re[e].phase = RE_RUN & re[e].issued[r] & !re[e].landed[r]
==>
begin
  mem_ver[out_buf[re[e].pic]][r] := re[e].pic;
  re[e].landed[r] := true;
end;

rule "write response"
  re[e].phase = RE_RUN & re[e].landed[r] & !re[e].acked[r]
==>
var n : cnt_t;
begin
  re[e].acked[r] := true;
  n := 0;
  for k : row_t do
    if n = k & re[e].acked[k] then n := n + 1; endif;
  endfor;
  re[e].progress := n;
end;
endruleset;

rule "picture done"
  re[e].phase = RE_RUN & re[e].progress = NR
==>
var p : pic_t;
begin
  p := re[e].pic;
  finished[p] := true;
  -- The partner's fence flag is cleared by a message, and neither engine
  -- takes new work until it has arrived.
  if re[other(e)].phase != RE_IDLE then
    msg.clear_pending[other(e)] := true;
  endif;
  clear_engine(e);
  if sync_mode & re[other(e)].phase = RE_IDLE then
    pair_busy := false;
    pair_rws := false;
  endif;
end;

rule "fence clear arrives"
  msg.clear_pending[e]
==>
begin
  re[e].fence_act := false;
  for b : buf_t do re[e].fenced[b] := false; endfor;
  msg.clear_pending[e] := false;
end;
endruleset;

rule "all pictures done"
  next_adm = NP & forall p : pic_t do finished[p] endforall
==>
begin
end;

-- ---------------------------------------------------------------------------
-- Properties
-- ---------------------------------------------------------------------------
invariant "one writer per buffer"
  !(re[0].phase = RE_RUN & re[1].phase = RE_RUN &
    out_buf[re[0].pic] = out_buf[re[1].pic]);

invariant "no write into a buffer the partner reads"
  forall e : re_t do
    (re[e].phase = RE_RUN & re[other(e)].phase = RE_RUN) ->
      !refs[re[other(e)].pic][out_buf[re[e].pic]] |
      re[other(e)].pic > re[e].pic
  endforall;

invariant "fences wait only on earlier pictures"
  forall e : re_t do
    (re[e].phase = RE_RUN & re[e].fence_act & !msg.clear_pending[e]) ->
      (re[other(e)].phase != RE_IDLE & re[other(e)].pic < re[e].pic)
  endforall;

invariant "progress never passes acknowledged rows"
  forall e : re_t do
    forall r : row_t do
      (re[e].phase = RE_RUN & re[e].progress > r) -> re[e].acked[r]
    endforall
  endforall;

-- ---------------------------------------------------------------------------
-- Cover points: each situation the properties are about is reached
-- ---------------------------------------------------------------------------
cover "fence wait"
  exists e : re_t do
    re[e].phase = RE_RUN & re[e].row < NR &
    exists b : buf_t do
      refs[re[e].pic][b] & !fence_ok(e, b, re[e].row)
    endexists
  endexists;

cover "buffer hold"
  exists e : re_t do re[e].phase = RE_HOLD & must_hold(e) endexists;

cover "RWS block"
  exists e : re_t do re[e].phase = RE_RUN & rws_blocked(e) endexists;

cover "abort while partner fenced"
  exists e : re_t do
    re[e].aborting & re[other(e)].phase = RE_RUN & re[other(e)].fence_act
  endexists;
