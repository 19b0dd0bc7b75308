-- ===========================================================================
-- lv_l1fill.m : L1 slot reservations with fills in any order
-- ===========================================================================

-- Left out: the second lane and the shared read port, the window walk and
-- row assembly (a read here is one tile read in walk order), the two beats
-- of a fill (one message here), the L2 and decompressor behind the port
-- (any answer order, any delay), the miss limit of the fill queue (bounded
-- by the ID space here) and the picture start, which empties the lane.

-- ---------------------------------------------------------------------------
-- Sizes: three tiles per slot, so fills collide and a third miss waits, and
-- fewer holding entries than slots, so a deferred miss can wait for one
-- ---------------------------------------------------------------------------
const
  NS   : 2;       -- L1 slots
  NT   : 6;       -- tiles, tile t maps to slot t mod NS
  NH   : 1;       -- holding entries
  NREQ : 7;       -- tile reads per run
  NQ   : 7;       -- read queue entries

type
  slot_t  : 0..NS-1;
  tile_t  : 0..NT-1;
  otile_t : 0..NT;            -- NT: none
  hold_t  : 0..NH-1;
  ohold_t : 0..NH;            -- NH: none
  cnt_t   : 0..NREQ;
  qpos_t  : 0..NQ-1;
  qcnt_t  : 0..NQ;

  -- fill IDs: one per slot for a direct miss, one per holding entry
  id_kind_t : enum { ID_SLOT, ID_HOLD };
  id_t : 0..NS+NH-1;

  hold_phase_t : enum { H_FREE, H_WAIT, H_HELD };

  slot_rec_t : record
    front        : otile_t;   -- tile of the queued reads, data in the slot
    front_landed : boolean;
    front_reads  : cnt_t;
    defer        : otile_t;   -- tile of a deferred miss
    defer_hold   : ohold_t;
    defer_reads  : cnt_t;
    ram          : otile_t;   -- tile whose data the slot RAM holds
  end;

  hold_rec_t : record
    phase : hold_phase_t;
    slot  : slot_t;
    tile  : tile_t;
    ram   : otile_t;          -- holding RAM contents
  end;

  read_t : record
    tile  : tile_t;
    index : cnt_t;
  end;

var
  slots    : array [slot_t] of slot_rec_t;
  holds    : array [hold_t] of hold_rec_t;
  queue    : array [qpos_t] of read_t;
  qlen     : qcnt_t;
  issued   : cnt_t;             -- reads taken by the tag check
  answered : cnt_t;             -- reads answered, in order
  -- memory side: reads in flight by ID and the tile each one reads
  mem_busy : array [id_t] of boolean;
  mem_tile : array [id_t] of tile_t;

-- ---------------------------------------------------------------------------
-- Helpers
-- ---------------------------------------------------------------------------
function slot_of(t : tile_t) : slot_t;
begin
  return t % NS;
end;

function tag_of(s : slot_t) : otile_t;
begin
  if slots[s].defer != NT then return slots[s].defer; endif;
  return slots[s].front;
end;

function slot_id(s : slot_t) : id_t;
begin
  return s;
end;

function hold_id(h : hold_t) : id_t;
begin
  return NS + h;
end;

function free_hold() : ohold_t;
var found : ohold_t;
begin
  found := NH;
  for h : hold_t do
    if holds[h].phase = H_FREE then found := h; endif;
  endfor;
  return found;
end;

procedure issue(i : id_t; t : tile_t);
begin
  assert !mem_busy[i] "fill ID reused while in flight";
  mem_busy[i] := true;
  mem_tile[i] := t;
end;

procedure push_read(t : tile_t);
begin
  assert qlen < NQ "read queue overflow";
  queue[qlen].tile := t;
  queue[qlen].index := issued;
  qlen := qlen + 1;
end;

-- The deferred tile becomes the slot's front once its data is in the slot
procedure promote(s : slot_t);
var h : hold_t;
begin
  h := slots[s].defer_hold;
  slots[s].front := slots[s].defer;
  slots[s].front_landed := true;
  slots[s].front_reads := slots[s].defer_reads;
  slots[s].defer := NT;
  slots[s].defer_hold := NH;
  slots[s].defer_reads := 0;
  holds[h].phase := H_FREE;
  undefine holds[h].slot;
  undefine holds[h].tile;
  holds[h].ram := NT;
end;

function older_done(s : slot_t) : boolean;
begin
  return slots[s].front_landed & slots[s].front_reads = 0;
end;

function queued_reads(s : slot_t) : cnt_t;
var n : cnt_t;
begin
  n := 0;
  for q : qpos_t do
    if q < qlen & slot_of(queue[q].tile) = s then n := n + 1; endif;
  endfor;
  return n;
end;

procedure reset_all();
begin
  for s : slot_t do
    slots[s].front := NT;
    slots[s].front_landed := false;
    slots[s].front_reads := 0;
    slots[s].defer := NT;
    slots[s].defer_hold := NH;
    slots[s].defer_reads := 0;
    slots[s].ram := NT;
  endfor;
  for h : hold_t do
    holds[h].phase := H_FREE;
    undefine holds[h].slot;
    undefine holds[h].tile;
    holds[h].ram := NT;
  endfor;
  for q : qpos_t do undefine queue[q]; endfor;
  qlen := 0;
  issued := 0;
  answered := 0;
  for i : id_t do
    mem_busy[i] := false;
    undefine mem_tile[i];
  endfor;
end;

startstate "start"
begin
  reset_all();
end;

-- ---------------------------------------------------------------------------
-- Tag check: one tile read in walk order
-- ---------------------------------------------------------------------------
-- A hit on the front or the deferred tile only queues the read. A miss into
-- a slot without queued reads reserves the slot, a miss into a slot with
-- queued reads and no deferred miss reserves a holding entry, and any other
-- miss is not taken.
ruleset t : tile_t do
  rule "tag check"
    issued < NREQ &
    (tag_of(slot_of(t)) = t |
     (slots[slot_of(t)].front_reads = 0 & slots[slot_of(t)].defer = NT) |
     (slots[slot_of(t)].defer = NT & free_hold() != NH))
  ==>
  var s : slot_t; h : ohold_t;
  begin
    s := slot_of(t);
    if tag_of(s) = t then
      if slots[s].defer = t then
        slots[s].defer_reads := slots[s].defer_reads + 1;
      else
        slots[s].front_reads := slots[s].front_reads + 1;
      endif;
    elsif slots[s].front_reads = 0 & slots[s].defer = NT then
      assert !mem_busy[slot_id(s)] "direct miss into a slot with a fill in flight";
      slots[s].front := t;
      slots[s].front_landed := false;
      slots[s].front_reads := 1;
      issue(slot_id(s), t);
    else
      h := free_hold();
      slots[s].defer := t;
      slots[s].defer_hold := h;
      slots[s].defer_reads := 1;
      holds[h].phase := H_WAIT;
      holds[h].slot := s;
      holds[h].tile := t;
      holds[h].ram := NT;
      issue(hold_id(h), t);
    endif;
    push_read(t);
    issued := issued + 1;
  end;
endruleset;

-- ---------------------------------------------------------------------------
-- Fills, in any order, each checked against what its reservation expects
-- ---------------------------------------------------------------------------
ruleset i : id_t do
  rule "fill"
    mem_busy[i]
  ==>
  var s : slot_t; h : hold_t; t : tile_t;
  begin
    t := mem_tile[i];
    mem_busy[i] := false;
    undefine mem_tile[i];
    if i < NS then
      s := i;
      assert slots[s].front = t & !slots[s].front_landed "slot fill not expected";
      slots[s].ram := t;
      slots[s].front_landed := true;
    else
      h := i - NS;
      assert holds[h].phase = H_WAIT & holds[h].tile = t "holding fill not expected";
      s := holds[h].slot;
      assert slots[s].defer = t & slots[s].defer_hold = h "holding fill of another slot";
      if older_done(s) then
        slots[s].ram := t;
        promote(s);
      else
        holds[h].ram := t;
        holds[h].phase := H_HELD;
      endif;
    endif;
  end;
endruleset;

-- A held fill is written once the older tile's reads are done
ruleset h : hold_t do
  rule "held fill written"
    holds[h].phase = H_HELD & older_done(holds[h].slot)
  ==>
  var s : slot_t;
  begin
    s := holds[h].slot;
    assert holds[h].ram = holds[h].tile "holding entry lost its fill";
    slots[s].ram := holds[h].ram;
    promote(s);
  end;
endruleset;

-- ---------------------------------------------------------------------------
-- Reads, in queue order, each once its tile is in its slot
-- ---------------------------------------------------------------------------
rule "read"
  qlen > 0 &
  slots[slot_of(queue[0].tile)].front = queue[0].tile &
  slots[slot_of(queue[0].tile)].front_landed
==>
var s : slot_t;
begin
  s := slot_of(queue[0].tile);
  assert queue[0].index = answered "read answered out of order";
  assert slots[s].ram = queue[0].tile "read returns another tile's data";
  assert slots[s].front_reads > 0 "read of a slot without queued reads";
  slots[s].front_reads := slots[s].front_reads - 1;
  answered := answered + 1;
  for q : qpos_t do
    if q < NQ - 1 then
      queue[q] := queue[q + 1];
    endif;
  endfor;
  undefine queue[NQ - 1];
  qlen := qlen - 1;
end;

rule "all answered, start again"
  answered = NREQ & forall i : id_t do !mem_busy[i] endforall
==>
begin
  reset_all();
end;

-- ---------------------------------------------------------------------------
-- Properties
-- ---------------------------------------------------------------------------
invariant "one reservation per holding entry"
  forall h : hold_t do
    holds[h].phase != H_FREE ->
      (slots[holds[h].slot].defer = holds[h].tile & slots[holds[h].slot].defer_hold = h)
  endforall;

invariant "a landed front owns its slot RAM"
  forall s : slot_t do
    (slots[s].front != NT & slots[s].front_landed) -> slots[s].ram = slots[s].front
  endforall;

invariant "queued reads match the slot counts"
  forall s : slot_t do
    slots[s].front_reads + slots[s].defer_reads = queued_reads(s)
  endforall;

cover "deferred fill lands before the older fill"
  exists h : hold_t do
    holds[h].phase = H_HELD & !slots[holds[h].slot].front_landed
  endexists;

cover "deferred fill waits for the older reads"
  exists h : hold_t do
    holds[h].phase = H_HELD & slots[holds[h].slot].front_landed
  endexists;
