-- the reorder buffer and the beat buffer are kept oldest first and shifted as they
-- free, so that states differing only in ring position are one state

const
  ENTRIES: 3;
  SLOTS: 2;
  WAYS: 2;

type
  row_t: scalarset(2);
  entry_t: 0..ENTRIES-1;
  count_t: 0..ENTRIES;
  slot_t: 0..SLOTS-1;
  way_t: 0..WAYS-1;

  -- a beat of row data, stale once memory has changed under it
  datum_t: record
    row: row_t;
    stale: boolean;
  end;

  entry_state_t: enum { FREE, ALLOCATED, COMPLETE, RELEASED, CONSUMED };

  entry_rec_t: record
    state: entry_state_t;
    follower: boolean;
    row: row_t;
    leader: entry_t;
    youngest: entry_t;
    slot: slot_t;
    fresh: boolean;
    reading: boolean;
    reserved: boolean;
    way: way_t;
  end;

  slot_rec_t: record
    owner: entry_t;
    data: datum_t;
  end;

  row_stage_t: record
    valid: boolean;
    row: row_t;
    matched: boolean;
    leader: entry_t;
  end;

  lookup_t: record
    valid: boolean;
    entry: entry_t;
    row: row_t;
    way: way_t;
  end;

  way_state_t: enum { INVALID, PENDING, VALID };

  way_rec_t: record
    state: way_state_t;
    tag: row_t;
    data: datum_t;
    cancelled: boolean;
  end;

  fill_t: record
    valid: boolean;
    way: way_t;
    data: datum_t;
  end;

  change_t: enum { IDLE, WAIT_FILLS, DRAIN };

var
  entries: array [entry_t] of entry_rec_t;
  live: count_t;
  released: count_t;
  consumed: count_t;
  slots: array [slot_t] of slot_rec_t;
  used: 0..SLOTS;

  window_valid: boolean;
  window_row: row_t;
  window_entry: entry_t;
  compare: row_stage_t;
  allocate: row_stage_t;

  tag_read: lookup_t;
  tag_compare: lookup_t;
  data_read: lookup_t;
  ways: array [way_t] of way_rec_t;
  lru: way_t;
  fill: fill_t;
  enabled: array [way_t] of boolean;
  change: change_t;

-- helpers

function source_of(e: entry_t): entry_t;
begin
  if entries[e].follower then
    return entries[e].leader;
  end;
  return e;
end;

procedure clear_lookup(var stage: lookup_t);
begin
  undefine stage;
  stage.valid := false;
end;

procedure clear_row_stage(var stage: row_stage_t);
begin
  undefine stage;
  stage.valid := false;
end;

procedure mark_stale(var d: datum_t; r: row_t);
begin
  if !isundefined(d.row) then
    if d.row = r then
      d.stale := true;
    end;
  end;
end;

procedure shift_lookup(var stage: lookup_t);
begin
  if stage.valid then
    assert stage.entry != 0 "lookup in flight for a freed entry";
    stage.entry := stage.entry - 1;
  end;
end;

-- way 0 is the one that software turns off and on
function may_reserve(w: way_t): boolean;
begin
  return enabled[w] & ways[w].state != PENDING & !(change != IDLE & w = 0);
end;

function victim(): 0..WAYS;
begin
  for w: way_t do
    if may_reserve(w) & ways[w].state = INVALID then
      return w;
    end;
  end;
  if may_reserve(lru) then
    return lru;
  end;
  for w: way_t do
    if may_reserve(w) then
      return w;
    end;
  end;
  return WAYS;
end;

-- a lookup enters the tag read only when the stage ahead has moved on, because the
-- reservation write of that lookup and this read would meet on one set in one cycle
function set_conflict(): boolean;
begin
  return tag_read.valid;
end;

procedure write_beat(e: entry_t; d: datum_t);
var
  s: slot_t;
begin
  assert entries[e].state = ALLOCATED & !entries[e].follower "beat for an entry that is not waiting for data";
  s := entries[e].slot;
  assert s < used & slots[s].owner = e "beat written into a slot the entry does not own";
  assert isundefined(slots[s].data.row) "beat slot written twice";
  slots[s].data := d;
  entries[e].state := COMPLETE;
end;

-- the oldest entry leaves, and every reference to a younger one moves down by one
procedure free_oldest();
var
  had_slot: boolean;
begin
  had_slot := !entries[0].follower;
  if had_slot then
    assert entries[0].slot = 0 "beat space freed out of order";
    for s: slot_t do
      if s + 1 < SLOTS then
        slots[s] := slots[s + 1];
      end;
    end;
    undefine slots[SLOTS - 1];
    used := used - 1;
  end;

  for e: entry_t do
    if e + 1 < ENTRIES then
      entries[e] := entries[e + 1];
    end;
  end;
  undefine entries[ENTRIES - 1];
  entries[ENTRIES - 1].state := FREE;

  for e: entry_t do
    if entries[e].state != FREE then
      if entries[e].follower then
        if isundefined(entries[e].leader) then
          -- consumed, and its leader already gone
        elsif entries[e].leader = 0 then
          assert entries[e].state = CONSUMED "leader freed while a follower still needs it";
          undefine entries[e].leader;
        else
          entries[e].leader := entries[e].leader - 1;
        end;
      else
        if !isundefined(entries[e].youngest) then
          entries[e].youngest := entries[e].youngest - 1;
        end;
        if had_slot then
          entries[e].slot := entries[e].slot - 1;
        end;
      end;
    end;
  end;
  for s: slot_t do
    if s < used then
      slots[s].owner := slots[s].owner - 1;
    end;
  end;

  if window_valid then
    assert window_entry != 0 "window holds a freed leader";
    window_entry := window_entry - 1;
  end;
  -- a match on the freed entry keeps no leader, which the re-check sees
  if allocate.valid & allocate.matched & !isundefined(allocate.leader) then
    if allocate.leader = 0 then
      undefine allocate.leader;
    else
      allocate.leader := allocate.leader - 1;
    end;
  end;
  shift_lookup(tag_read);
  shift_lookup(tag_compare);
  shift_lookup(data_read);

  live := live - 1;
  released := released - 1;
  consumed := consumed - 1;
end;

-- the match stands only while its leader is allocated and not yet released
function recheck_passes(): boolean;
begin
  if isundefined(allocate.leader) then
    return false;
  end;
  return (entries[allocate.leader].state = ALLOCATED | entries[allocate.leader].state = COMPLETE)
         & !entries[allocate.leader].follower;
end;

-- one clock edge

procedure clock(has_row: boolean; r: row_t);
var
  hit_way: 0..WAYS;
  reserve_way: 0..WAYS;
  pending_match: boolean;
  admit: boolean;
  tag_written: boolean;
  hit_data: datum_t;
  alloc_kind: 0..2;
  e: entry_t;
  next_compare: row_stage_t;
  next_allocate: row_stage_t;
  next_tag_read: lookup_t;
  next_tag_compare: lookup_t;
  next_data_read: lookup_t;
begin
  clear_lookup(next_data_read);
  clear_lookup(next_tag_compare);
  clear_lookup(next_tag_read);
  tag_written := false;

  -- hit data read
  if data_read.valid then
    assert enabled[data_read.way] "hit read of a powered-down way";
    hit_data := ways[data_read.way].data;
    assert !isundefined(hit_data.row) "hit read of a way with no data";
    write_beat(data_read.entry, hit_data);
  end;

  -- tag compare, reservation of a victim with its pending bit
  if tag_compare.valid then
    hit_way := WAYS;
    pending_match := false;
    for w: way_t do
      if enabled[w] & ways[w].state = VALID & ways[w].tag = tag_compare.row then
        hit_way := w;
      end;
      if ways[w].state = PENDING & ways[w].tag = tag_compare.row then
        pending_match := true;
      end;
    end;
    e := tag_compare.entry;
    if hit_way != WAYS then
      next_data_read := tag_compare;
      next_data_read.way := hit_way;
      lru := (hit_way + 1) % WAYS;
    else
      entries[e].reading := true;
      entries[e].reserved := false;
      cover pending_match "miss on a pending line";
      if !pending_match then
        reserve_way := victim();
        if reserve_way != WAYS then
          ways[reserve_way].state := PENDING;
          ways[reserve_way].tag := tag_compare.row;
          undefine ways[reserve_way].data;
          ways[reserve_way].cancelled := false;
          lru := (reserve_way + 1) % WAYS;
          tag_written := true;
          entries[e].reserved := true;
          entries[e].way := reserve_way;
        end;
      end;
    end;
  end;

  -- tag read
  if tag_read.valid then
    assert !tag_written "tag RAM read and written on one set in one cycle";
    next_tag_compare := tag_read;
  end;

  -- fill, which yields to a hit read of its way
  if fill.valid & !(data_read.valid & data_read.way = fill.way) then
    assert ways[fill.way].state = PENDING "fill for a way that is not pending";
    assert enabled[fill.way] "fill into a powered-down way";
    if ways[fill.way].cancelled then
      cover true "fill of a line pending across an invalidate";
      undefine ways[fill.way];
      ways[fill.way].state := INVALID;
    else
      ways[fill.way].state := VALID;
      ways[fill.way].data := fill.data;
    end;
    undefine fill;
    fill.valid := false;
  end;

  -- way change, applied once the way has no pending line and the bank is empty
  if change = WAIT_FILLS & ways[0].state != PENDING then
    change := DRAIN;
  elsif change = DRAIN & !tag_read.valid & !tag_compare.valid & !data_read.valid then
    cover ways[0].state = VALID "way turned off with a valid line";
    undefine ways[0];
    ways[0].state := INVALID;
    enabled[0] := false;
    change := IDLE;
  end;

  -- allocation of a follower if the match still stands, else of a read
  admit := !set_conflict() & change != DRAIN;
  alloc_kind := 0;
  if allocate.valid & live < ENTRIES then
    e := live;
    if allocate.matched then
      if recheck_passes() then
        assert !isundefined(allocate.leader) "row follows a leader that has been freed";
        assert entries[allocate.leader].row = allocate.row "window match points at another row";
        alloc_kind := 1;
      end;
      cover alloc_kind = 0 "match dropped by the allocation re-check";
    end;
    if alloc_kind = 0 & used < SLOTS & admit then
      alloc_kind := 2;
    end;
    cover alloc_kind = 0 & used < SLOTS & !admit "allocation held by the set-conflict stall";
  end;

  -- compare against the window and the row being allocated
  next_compare := compare;
  next_allocate := allocate;
  if !allocate.valid | alloc_kind != 0 then
    next_allocate := compare;
    if compare.valid then
      next_allocate.matched := false;
      if alloc_kind = 2 & allocate.row = compare.row then
        next_allocate.matched := true;
        next_allocate.leader := e;
      elsif alloc_kind = 1 & allocate.row = compare.row then
        next_allocate.matched := true;
        next_allocate.leader := allocate.leader;
      elsif window_valid then
        if window_row = compare.row then
          next_allocate.matched := true;
          next_allocate.leader := window_entry;
        end;
      end;
      if !next_allocate.matched then
        undefine next_allocate.leader;
      end;
    end;
    clear_row_stage(next_compare);
    if has_row then
      next_compare.valid := true;
      next_compare.row := r;
      next_compare.matched := false;
    end;
  end;

  if alloc_kind != 0 then
    undefine entries[e];
    entries[e].state := ALLOCATED;
    entries[e].row := allocate.row;
    entries[e].fresh := true;
    entries[e].reading := false;
    live := live + 1;
    if alloc_kind = 1 then
      entries[e].follower := true;
      entries[e].leader := allocate.leader;
      entries[allocate.leader].youngest := e;
    else
      entries[e].follower := false;
      entries[e].slot := used;
      slots[used].owner := e;
      used := used + 1;
      window_valid := true;
      window_row := allocate.row;
      window_entry := e;
      next_tag_read.valid := true;
      next_tag_read.entry := e;
      next_tag_read.row := allocate.row;
    end;
  end;

  compare := next_compare;
  allocate := next_allocate;
  tag_read := next_tag_read;
  tag_compare := next_tag_compare;
  data_read := next_data_read;

  -- free in order, a leader once its youngest follower is consumed
  if live > 0 & entries[0].state = CONSUMED then
    if isundefined(entries[0].youngest) then
      free_oldest();
    elsif entries[entries[0].youngest].state = CONSUMED then
      free_oldest();
    end;
  end;
end;

startstate
begin
  undefine entries;
  for e: entry_t do
    entries[e].state := FREE;
  end;
  live := 0;
  released := 0;
  consumed := 0;
  undefine slots;
  used := 0;

  window_valid := false;
  undefine window_row;
  undefine window_entry;
  clear_row_stage(compare);
  clear_row_stage(allocate);

  clear_lookup(tag_read);
  clear_lookup(tag_compare);
  clear_lookup(data_read);
  undefine ways;
  for w: way_t do
    ways[w].state := INVALID;
    enabled[w] := true;
  end;
  lru := 0;
  undefine fill;
  fill.valid := false;
  change := IDLE;
end;

rule "cycle"
  true
==>
var
  r: row_t;
begin
  undefine r;
  clock(false, r);
end;

ruleset r: row_t do
  rule "cycle with a new row"
    true
  ==>
  begin
    clock(true, r);
  end;
end;

-- memory returns a missed read, ahead of or behind the others

ruleset e: entry_t do
  rule "read data"
    entries[e].state = ALLOCATED & entries[e].reading & (!entries[e].reserved | !fill.valid)
  ==>
  var
    d: datum_t;
  begin
    d.row := entries[e].row;
    d.stale := false;
    entries[e].reading := false;
    write_beat(e, d);
    if entries[e].reserved then
      fill.valid := true;
      fill.way := entries[e].way;
      fill.data := d;
    end;
  end;
end;

-- unpack releases in issue order and consumes what it has released

rule "release"
  released < live
  & (entries[released].state = COMPLETE
     | (entries[released].state = ALLOCATED & entries[released].follower))
==>
var
  e: entry_t;
  source: entry_t;
  s: slot_t;
begin
  e := released;
  source := source_of(e);
  if entries[e].follower then
    assert entries[source].state = RELEASED | entries[source].state = CONSUMED "follower released before its leader";
    cover entries[source].state = CONSUMED & entries[e].fresh "follower released after its leader was consumed";
  end;
  s := entries[source].slot;
  assert s < used & slots[s].owner = source "row data read from a slot its leader no longer owns";
  assert slots[s].data.row = entries[e].row "row released with another row's data";
  assert !(entries[e].fresh & slots[s].data.stale) "row requested after an invalidate got older data";
  entries[e].state := RELEASED;
  if window_valid then
    if window_entry = e then
      window_valid := false;
      undefine window_row;
      undefine window_entry;
    end;
  end;
  released := released + 1;
end;

rule "consume"
  consumed < released
==>
begin
  assert slots[entries[source_of(consumed)].slot].owner = source_of(consumed) "unpack read a slot its row no longer owns";
  entries[consumed].state := CONSUMED;
  consumed := consumed + 1;
end;

-- software

ruleset r: row_t do
  rule "table update and invalidate"
    true
  ==>
  begin
    for s: slot_t do
      mark_stale(slots[s].data, r);
    end;
    for w: way_t do
      mark_stale(ways[w].data, r);
    end;
    mark_stale(fill.data, r);
    for e: entry_t do
      if entries[e].state != FREE then
        if entries[e].row = r then
          entries[e].fresh := false;
        end;
      end;
    end;

    -- a pending line keeps its way until its fill arrives, and then ends invalid
    for w: way_t do
      if ways[w].state = VALID then
        ways[w].state := INVALID;
        undefine ways[w].tag;
        if !(data_read.valid & data_read.way = w) then
          undefine ways[w].data;
        end;
      elsif ways[w].state = PENDING then
        ways[w].cancelled := true;
      end;
    end;

    -- windows cleared and matches cancelled
    window_valid := false;
    undefine window_row;
    undefine window_entry;
    if allocate.valid then
      allocate.matched := false;
      undefine allocate.leader;
    end;
  end;
end;

rule "way 0 enable change"
  change = IDLE
==>
begin
  if enabled[0] then
    change := WAIT_FILLS;
  else
    enabled[0] := true;
  end;
end;

-- properties

invariant "beat slots owned by live reads"
  forall s: slot_t do
    s < used -> (slots[s].owner < live & !entries[slots[s].owner].follower
                 & entries[slots[s].owner].slot = s)
  end;

invariant "release order"
  forall e: entry_t do
    (e < released -> (entries[e].state = RELEASED | entries[e].state = CONSUMED))
    & (e >= released -> (entries[e].state != RELEASED & entries[e].state != CONSUMED))
  end;

invariant "no line stays pending once the port is idle"
  (live = 0 & !fill.valid) -> forall w: way_t do ways[w].state != PENDING end;

liveness "port and bank drain"
  live = 0 & !compare.valid & !allocate.valid & !tag_read.valid
  & !tag_compare.valid & !data_read.valid & !fill.valid & change = IDLE;
