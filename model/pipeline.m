-- the model is cut down to check in under five minutes. It has port 0 only, so the ties between the
-- ports and the second port's reservations and fills are left out, and unpack consumes a row in the
-- step that releases it. Deadlock is checked by a drain inside one rule, because the final pass of
-- a liveness property over 1.5 million states took longer than the rest of the run. The
-- counterexamples M1 to M4 need port 0 alone: a fill that waits across an update and its invalidate
-- (M1), a row allocated behind its leader after an invalidate (M2), two missing lookups on
-- consecutive edges (M3) and a hit in the bank when way 0 is turned off (M4). With its rule undone,
-- each fails its assertion again.

-- the reorder buffer and the beat buffer are kept oldest first and shifted as they
-- free, so that states differing only in ring position are one state

const
  ENTRIES: 2;
  SLOTS: 2;
  WAYS: 2;
  DRAIN_EDGES: 40;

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

  entry_state_t: enum { FREE, ALLOCATED, COMPLETE, CONSUMED };

  entry_rec_t: record
    state: entry_state_t;
    follower: boolean;
    row: row_t;
    leader: entry_t;
    youngest: entry_t;
    slot: slot_t;
    fresh: boolean;
    waiting: boolean;
    reading: boolean;
    reserved: boolean;
    way: way_t;
  end;

  slot_rec_t: record
    owner: entry_t;
    data: datum_t;
  end;

  compare_stage_t: record
    valid: boolean;
    row: row_t;
  end;

  select_stage_t: record
    valid: boolean;
    row: row_t;
    matched: boolean;
    ahead: boolean;
  end;

  allocate_stage_t: record
    valid: boolean;
    row: row_t;
    matched: boolean;
    leader: entry_t;
  end;

  lookup_t: record
    valid: boolean;
    entry: entry_t;
    row: row_t;
    hit: boolean;
    reserved: boolean;
    way: way_t;
    data: datum_t;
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
  slots: array [slot_t] of slot_rec_t;
  used: 0..SLOTS;

  window_valid: boolean;
  window_row: row_t;
  window_entry: entry_t;
  compare: compare_stage_t;
  select: select_stage_t;
  allocate: allocate_stage_t;

  tag_read: lookup_t;
  tag_compare: lookup_t;
  data_read: lookup_t;
  output: lookup_t;
  ways: array [way_t] of way_rec_t;
  lru: way_t;
  fill: fill_t;
  fill_hold: boolean;

  mask: boolean;
  enabled: array [way_t] of boolean;
  change: change_t;
  pending_late: boolean;

  update_pending: boolean;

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

procedure clear_fill(var fill: fill_t);
begin
  undefine fill;
  fill.valid := false;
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

procedure stale_lookup(var stage: lookup_t; r: row_t);
begin
  if stage.valid then
    mark_stale(stage.data, r);
  end;
end;

-- way 0 is the one that software turns off and on
function reservable(w: way_t): boolean;
begin
  if w = 0 then
    return enabled[0] & mask & change = IDLE;
  end;
  return enabled[w];
end;

-- the lowest empty way first, else the way the lru bit points at
function victim(): 0..WAYS;
begin
  for w: way_t do
    if reservable(w) & ways[w].state = INVALID then
      return w;
    end;
  end;
  if reservable(lru) & ways[lru].state != PENDING then
    return lru;
  end;
  for w: way_t do
    if reservable(w) & ways[w].state != PENDING then
      return w;
    end;
  end;
  return WAYS;
end;

function bank_empty(): boolean;
begin
  return !tag_read.valid & !tag_compare.valid & !data_read.valid;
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
  undefine entries[e].waiting;
  undefine entries[e].reading;
  undefine entries[e].reserved;
  undefine entries[e].way;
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

  -- a freed leader has been released, so it holds no window slot and no match
  if window_valid then
    assert window_entry != 0 "window holds a freed leader";
    window_entry := window_entry - 1;
  end;
  if allocate.valid & allocate.matched then
    assert allocate.leader != 0 "match held on a freed leader";
    allocate.leader := allocate.leader - 1;
  end;
  shift_lookup(tag_read);
  shift_lookup(tag_compare);
  shift_lookup(data_read);
  shift_lookup(output);

  live := live - 1;
  released := released - 1;
end;

-- the reorder buffer takes a follower only while its leader is allocated and not released
function leader_waiting(l: entry_t): boolean;
begin
  return (entries[l].state = ALLOCATED | entries[l].state = COMPLETE) & !entries[l].follower;
end;

-- one clock edge, with the row entering the compare stage and an invalidate in the cycle
-- before it

procedure clock(has_row: boolean; r: row_t; invalidate: boolean);
var
  hit_way: 0..WAYS;
  reserve_way: 0..WAYS;
  pending_match: boolean;
  tag_written: boolean;
  held: boolean;
  d: datum_t;
  e: entry_t;
  oldest: 0..ENTRIES;
  stall: boolean;
  blocked: boolean;
  fire: boolean;
  fill_good: boolean;
  pending_now: boolean;
  follower: boolean;
  accept: boolean;
  insert: boolean;
  allocate_advance: boolean;
  select_advance: boolean;
  compare_advance: boolean;
  compare_match: boolean;
  compare_ahead: boolean;
  use_ahead: boolean;
  select_stands: boolean;
  next_compare: compare_stage_t;
  next_select: select_stage_t;
  next_allocate: allocate_stage_t;
  next_tag_read: lookup_t;
  next_tag_compare: lookup_t;
  next_data_read: lookup_t;
  next_output: lookup_t;
begin
  clear_lookup(next_output);
  clear_lookup(next_data_read);
  clear_lookup(next_tag_compare);
  clear_lookup(next_tag_read);
  tag_written := false;
  reserve_way := WAYS;
  pending_now := ways[0].state = PENDING;
  held := fill_hold;

  -- result to the port
  if output.valid then
    e := output.entry;
    if output.hit then
      write_beat(e, output.data);
    else
      entries[e].reading := true;
      entries[e].reserved := output.reserved;
      if output.reserved then
        entries[e].way := output.way;
      end;
    end;
  end;

  -- data read, the line leaving through the ram output register a cycle later
  if data_read.valid then
    next_output := data_read;
    if data_read.hit then
      assert enabled[data_read.way] "hit read of a powered-down way";
      d := ways[data_read.way].data;
      assert !isundefined(d.row) "hit read of a way with no data";
      next_output.data := d;
      if ways[data_read.way].state = INVALID then
        undefine ways[data_read.way].data;
      end;
    end;
  end;

  -- tag compare
  if tag_compare.valid then
    hit_way := WAYS;
    pending_match := false;
    for w: way_t do
      if ways[w].state = VALID & ways[w].tag = tag_compare.row then
        hit_way := w;
      end;
      if ways[w].state = PENDING & ways[w].tag = tag_compare.row then
        pending_match := true;
      end;
    end;
    next_data_read := tag_compare;
    next_data_read.reserved := false;
    if hit_way != WAYS then
      next_data_read.hit := true;
      next_data_read.way := hit_way;
      lru := (hit_way + 1) % WAYS;
    else
      next_data_read.hit := false;
      cover pending_match "miss on a pending line";
      if !pending_match then
        reserve_way := victim();
        if reserve_way != WAYS then
          next_data_read.reserved := true;
          next_data_read.way := reserve_way;
          lru := (reserve_way + 1) % WAYS;
          tag_written := true;
        end;
      end;
    end;
  end;

  -- tag read, never on the set that a reservation writes in the same cycle
  if tag_read.valid then
    assert !tag_written "tag RAM read and written on one set in one cycle";
    next_tag_compare := tag_read;
  end;

  -- the fill, which yields to a hit read of its way
  blocked := false;
  fill_good := false;
  if fill.valid then
    fill_good := !ways[fill.way].cancelled & !invalidate;
    blocked := !ways[fill.way].cancelled & data_read.valid & data_read.hit
               & data_read.way = fill.way;
  end;
  fire := fill.valid & !blocked;
  fill_hold := blocked;

  -- line state: invalidate and the end of a way change first, then fills and reservations
  for w: way_t do
    if ways[w].state = VALID then
      if invalidate | (change = DRAIN & bank_empty() & w = 0) then
        d := ways[w].data;
        undefine ways[w];
        ways[w].state := INVALID;
        if next_data_read.valid & next_data_read.hit & next_data_read.way = w then
          ways[w].data := d;
        end;
      end;
    end;
  end;
  if fire then
    assert ways[fill.way].state = PENDING "fill for a way that is not pending";
    assert enabled[fill.way] "fill into a powered-down way";
    if fill_good then
      ways[fill.way].state := VALID;
      ways[fill.way].data := fill.data;
      undefine ways[fill.way].cancelled;
    else
      cover true "fill of a line pending across an invalidate";
      undefine ways[fill.way];
      ways[fill.way].state := INVALID;
    end;
    clear_fill(fill);
  end;
  if invalidate then
    for w: way_t do
      if ways[w].state = PENDING then
        ways[w].cancelled := true;
      end;
    end;
  end;
  if reserve_way != WAYS then
    ways[reserve_way].state := PENDING;
    ways[reserve_way].tag := tag_compare.row;
    undefine ways[reserve_way].data;
    ways[reserve_way].cancelled := invalidate;
    cover invalidate "reservation in the cycle of an invalidate";
  end;

  -- way change, applied once the way has no pending line and every bank is empty
  if change = IDLE then
    if mask & !enabled[0] then
      enabled[0] := true;
    elsif !mask & enabled[0] then
      change := WAIT_FILLS;
      pending_late := pending_now;
    end;
  elsif change = WAIT_FILLS then
    if !pending_late then
      change := DRAIN;
      undefine pending_late;
    else
      pending_late := pending_now;
    end;
  elsif bank_empty() then
    cover output.valid "way turned off with a hit leaving the output stage";
    enabled[0] := false;
    change := IDLE;
  end;

  -- arbitration, behind a lookup of the same set in the tag read and a held fill
  oldest := ENTRIES;
  for k: entry_t do
    if oldest = ENTRIES & k < live then
      if entries[k].state = ALLOCATED & !entries[k].follower & entries[k].waiting then
        oldest := k;
      end;
    end;
  end;
  stall := tag_read.valid | held | change = DRAIN;
  if !stall & oldest != ENTRIES then
    next_tag_read.valid := true;
    next_tag_read.entry := oldest;
    next_tag_read.row := entries[oldest].row;
    entries[oldest].waiting := false;
  end;

  -- allocation, where the reorder buffer checks the match once more
  follower := false;
  accept := false;
  if allocate.valid & live < ENTRIES then
    if allocate.matched & !invalidate then
      assert leader_waiting(allocate.leader) "match held on a leader that has been released";
      assert entries[allocate.leader].row = allocate.row "window match points at another row";
      follower := true;
    end;
    accept := follower | used < SLOTS;
  end;
  insert := accept & !follower;
  if live < ENTRIES then
    e := live;
  end;
  allocate_advance := !allocate.valid | accept;
  select_advance := !select.valid | allocate_advance;
  compare_advance := !compare.valid | select_advance;

  -- compare against the window and the row allocated now, noting a match on the row ahead
  compare_match := false;
  compare_ahead := false;
  if compare.valid & !invalidate then
    if insert then
      compare_match := allocate.row = compare.row;
    elsif window_valid then
      compare_match := window_row = compare.row;
    end;
    if allocate_advance then
      compare_ahead := select.valid & select.row = compare.row;
    else
      compare_ahead := allocate.valid & allocate.row = compare.row;
    end;
  end;

  -- select, whose slot match is dropped when the slot is overwritten
  use_ahead := select.valid & select.ahead & insert;
  cover select.valid & select.matched & insert & !use_ahead "select match dropped by an overwrite";
  select_stands := select.valid & !invalidate & (use_ahead | (select.matched & !insert));

  next_compare := compare;
  if compare_advance then
    undefine next_compare;
    next_compare.valid := has_row;
    if has_row then
      next_compare.row := r;
    end;
  end;

  next_select := select;
  if select_advance then
    undefine next_select;
    next_select.valid := compare.valid;
    if compare.valid then
      next_select.row := compare.row;
      next_select.matched := compare_match;
      next_select.ahead := compare_ahead;
    end;
  elsif select.valid then
    next_select.matched := select.matched & !insert & !invalidate;
    next_select.ahead := select.ahead & !invalidate;
  end;

  next_allocate := allocate;
  if allocate_advance then
    undefine next_allocate;
    next_allocate.valid := select.valid;
    if select.valid then
      next_allocate.row := select.row;
      next_allocate.matched := select_stands;
      if use_ahead then
        next_allocate.leader := e;
        cover true "match on the row allocated in the same cycle";
      elsif select_stands then
        next_allocate.leader := window_entry;
      end;
    end;
  elsif allocate.valid & invalidate then
    next_allocate.matched := false;
    undefine next_allocate.leader;
  end;

  if accept then
    undefine entries[e];
    entries[e].state := ALLOCATED;
    entries[e].row := allocate.row;
    entries[e].fresh := true;
    entries[e].reading := false;
    live := live + 1;
    if follower then
      entries[e].follower := true;
      entries[e].leader := allocate.leader;
      entries[allocate.leader].youngest := e;
    else
      entries[e].follower := false;
      entries[e].slot := used;
      entries[e].waiting := true;
      slots[used].owner := e;
      used := used + 1;
    end;
  end;

  -- an invalidate wins over the insert of the same cycle
  if invalidate then
    window_valid := false;
    undefine window_row;
    undefine window_entry;
    update_pending := false;
  elsif insert then
    window_valid := true;
    window_row := allocate.row;
    window_entry := e;
  end;

  compare := next_compare;
  select := next_select;
  allocate := next_allocate;
  tag_read := next_tag_read;
  tag_compare := next_tag_compare;
  data_read := next_data_read;
  output := next_output;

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
  undefine slots;
  used := 0;

  window_valid := false;
  undefine window_row;
  undefine window_entry;
  undefine compare;
  compare.valid := false;
  undefine select;
  select.valid := false;
  undefine allocate;
  allocate.valid := false;

  clear_lookup(tag_read);
  clear_lookup(tag_compare);
  clear_lookup(data_read);
  clear_lookup(output);
  undefine ways;
  for w: way_t do
    ways[w].state := INVALID;
    enabled[w] := true;
  end;
  lru := 0;
  clear_fill(fill);
  fill_hold := false;

  mask := true;
  change := IDLE;
  undefine pending_late;
  update_pending := false;
end;

rule "cycle"
  true
==>
var
  r: row_t;
begin
  undefine r;
  clock(false, r, update_pending);
end;

ruleset r: row_t do
  rule "cycle with a new row"
    true
  ==>
  begin
    clock(true, r, update_pending);
  end;
end;

-- memory returns a missed read, ahead of or behind the others, once the fill queue has room

function returnable(e: entry_t): boolean;
begin
  return e < live & entries[e].state = ALLOCATED & !entries[e].follower & entries[e].reading
         & !fill.valid;
end;

procedure return_read(e: entry_t);
var
  d: datum_t;
begin
  d.row := entries[e].row;
  d.stale := false;
  if entries[e].reserved then
    fill.valid := true;
    fill.way := entries[e].way;
    fill.data := d;
  end;
  write_beat(e, d);
end;

ruleset e: entry_t do
  rule "read data"
    returnable(e)
  ==>
  begin
    return_read(e);
  end;
end;

-- unpack releases and consumes in issue order

function releasable(): boolean;
begin
  return released < live
         & (entries[released].state = COMPLETE
            | (entries[released].state = ALLOCATED & entries[released].follower));
end;

procedure release_oldest();
var
  e: entry_t;
  source: entry_t;
  s: slot_t;
begin
  e := released;
  source := source_of(e);
  if entries[e].follower then
    assert entries[source].state = CONSUMED "follower released before its leader";
  end;
  s := entries[source].slot;
  assert s < used & slots[s].owner = source "row data read from a slot its leader no longer owns";
  assert slots[s].data.row = entries[e].row "row released with another row's data";
  assert !(entries[e].fresh & slots[s].data.stale) "row allocated after an invalidate got older data";
  entries[e].state := CONSUMED;
  undefine entries[e].fresh;

  -- the leader's window slot and every match on it are dropped in the release cycle
  if window_valid then
    if window_entry = e then
      window_valid := false;
      undefine window_row;
      undefine window_entry;
      if select.valid & select.matched then
        cover true "select match dropped by its leader's release";
        select.matched := false;
      end;
    end;
  end;
  if allocate.valid & allocate.matched then
    if allocate.leader = e then
      cover true "allocation match dropped by its leader's release";
      allocate.matched := false;
      undefine allocate.leader;
    end;
  end;
  released := released + 1;
end;

rule "release"
  releasable()
==>
begin
  release_oldest();
end;

-- the port drains once rows stop arriving and software stops, with memory returning every read
-- it can and unpack releasing every row it can before each edge. The drain runs inside one rule,
-- so none of its steps is stored. It starts only with no update pending and the fill queue
-- empty, which every state reaches at its next edge, because a fill is never held (an invariant
-- below).

function idle(): boolean;
begin
  return live = 0 & !compare.valid & !select.valid & !allocate.valid & !tag_read.valid
         & !tag_compare.valid & !data_read.valid & !output.valid & !fill.valid
         & change = IDLE
         & forall w: way_t do ways[w].state != PENDING end;
end;

rule "drain"
  !idle() & !update_pending & !fill.valid
==>
var
  edges: 0..DRAIN_EDGES;
  r: row_t;
begin
  undefine r;
  edges := 0;
  while !idle() & edges < DRAIN_EDGES do
    for e: entry_t do
      if returnable(e) then
        return_read(e);
      end;
    end;
    while releasable() do
      release_oldest();
    end;
    clock(false, r, update_pending);
    edges := edges + 1;
  end;
  assert idle() "port does not drain";
end;

-- software

ruleset r: row_t do
  rule "table update"
    !update_pending
  ==>
  begin
    for s: slot_t do
      mark_stale(slots[s].data, r);
    end;
    for w: way_t do
      mark_stale(ways[w].data, r);
    end;
    mark_stale(fill.data, r);
    stale_lookup(tag_read, r);
    stale_lookup(tag_compare, r);
    stale_lookup(data_read, r);
    stale_lookup(output, r);
    for e: entry_t do
      if entries[e].state = ALLOCATED | entries[e].state = COMPLETE then
        if entries[e].row = r then
          entries[e].fresh := false;
        end;
      end;
    end;
    update_pending := true;
  end;
end;

rule "way 0 mask write"
  change = IDLE & mask = enabled[0]
==>
begin
  mask := !mask;
end;

-- properties

invariant "beat slots owned by live reads"
  forall s: slot_t do
    s < used -> (slots[s].owner < live & !entries[slots[s].owner].follower
                 & entries[slots[s].owner].slot = s)
  end;

invariant "release order"
  forall e: entry_t do
    (e < released -> entries[e].state = CONSUMED)
    & (e >= released -> entries[e].state != CONSUMED)
  end;

invariant "a fill is never held by a hit"
  !fill_hold;

invariant "a powered-down way holds no line"
  !enabled[0] -> ways[0].state = INVALID;

invariant "no line stays pending once the port is idle"
  (live = 0 & !fill.valid & !tag_read.valid & !tag_compare.valid & !data_read.valid
   & !output.valid)
  -> forall w: way_t do ways[w].state != PENDING end;
