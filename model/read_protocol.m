-- the reorder buffer and the beat buffer are kept oldest first and shifted as they
-- free, so that states differing only in ring position are one state

const
  ENTRIES: 3;
  BEATS: 2;
  GROUPS: 2;
  IDS: 2;
  PER_ID: 1;
  WAYS: 2;

type
  row_t: scalarset(2);
  job_t: enum { ZERO_RULE_JOB, ABORT_RULE_JOB };
  id_t: scalarset(IDS);
  entry_t: 0..ENTRIES-1;
  count_t: 0..ENTRIES;
  group_t: 0..GROUPS-1;
  beat_t: 0..BEATS-1;
  way_t: 0..WAYS-1;

  -- a beat of row data as memory returned it
  datum_t: record
    row: row_t;
    beat: beat_t;
  end;

  entry_state_t: enum { FREE, ALLOCATED, COMPLETE, RELEASED, CONSUMED };

  entry_rec_t: record
    state: entry_state_t;
    follower: boolean;
    row: row_t;
    job: job_t;
    leader: entry_t;
    youngest: entry_t;
    group: group_t;
    arrived: 0..BEATS;
    failed: boolean;
    tail: datum_t;
  end;

  -- one group holds the beats of one row
  group_rec_t: record
    owner: entry_t;
    data: array [beat_t] of datum_t;
  end;

  burst_t: record
    entry: entry_t;
    row: row_t;
    first: beat_t;
    count: 1..BEATS;
    received: 0..BEATS-1;
    reserved: array [beat_t] of boolean;
    way: array [beat_t] of way_t;
  end;

  fifo_t: record
    count: 0..PER_ID;
    items: array [0..PER_ID-1] of burst_t;
  end;

  way_state_t: enum { INVALID, PENDING, VALID };

  way_rec_t: record
    state: way_state_t;
    row: row_t;
    beat: beat_t;
    data: datum_t;
  end;

  fill_t: record
    valid: boolean;
    way: way_t;
    data: datum_t;
    failed: boolean;
  end;

  job_state_t: enum { RUNNING, ABORTED };

var
  entries: array [entry_t] of entry_rec_t;
  live: count_t;
  released: count_t;
  consumed: count_t;
  groups: array [group_t] of group_rec_t;
  used: 0..GROUPS;

  fifos: array [id_t] of fifo_t;
  ways: array [way_t] of way_rec_t;
  lru: way_t;
  fill: fill_t;

  window_valid: boolean;
  window_row: row_t;
  window_entry: entry_t;

  jobs: array [job_t] of job_state_t;

-- helpers

function source_of(e: entry_t): entry_t;
begin
  if entries[e].follower then
    return entries[e].leader;
  end;
  return e;
end;

function job_live(j: job_t): boolean;
begin
  return exists e: entry_t do e < live & entries[e].job = j end;
end;

function lookup_hit(r: row_t; b: beat_t): 0..WAYS;
begin
  for w: way_t do
    if ways[w].state = VALID & ways[w].row = r & ways[w].beat = b then
      return w;
    end;
  end;
  return WAYS;
end;

function lookup_pending(r: row_t; b: beat_t): boolean;
begin
  return exists w: way_t do ways[w].state = PENDING & ways[w].row = r & ways[w].beat = b end;
end;

function victim(): 0..WAYS;
begin
  for w: way_t do
    if ways[w].state = INVALID then
      return w;
    end;
  end;
  if ways[lru].state = VALID then
    return lru;
  end;
  for w: way_t do
    if ways[w].state = VALID then
      return w;
    end;
  end;
  return WAYS;
end;

function window_match(r: row_t): boolean;
begin
  if window_valid then
    return window_row = r;
  end;
  return false;
end;

-- a read needs a beat group and, if any beat misses, room on its ID
function issue_ready(r: row_t; id: id_t): boolean;
begin
  if window_match(r) then
    return true;
  end;
  if used = GROUPS then
    return false;
  end;
  return fifos[id].count < PER_ID | forall b: beat_t do lookup_hit(r, b) != WAYS end;
end;

-- beat buffer write port, taking R beats and hit data alike
procedure write_beat(e: entry_t; b: beat_t; d: datum_t);
var
  g: group_t;
begin
  assert e < live & entries[e].state = ALLOCATED & !entries[e].follower "beat for an entry that is not waiting for data";
  g := entries[e].group;
  assert g < used & groups[g].owner = e "beat written into a group the entry does not own";
  assert isundefined(groups[g].data[b].row) "beat slot written twice";
  groups[g].data[b] := d;
  if b = BEATS - 1 then
    entries[e].tail := d;
  end;
  entries[e].arrived := entries[e].arrived + 1;
  if entries[e].arrived = BEATS then
    entries[e].state := COMPLETE;
  end;
end;

procedure check_row(e: entry_t);
var
  source: entry_t;
  g: group_t;
begin
  source := source_of(e);
  g := entries[source].group;
  assert g < used & groups[g].owner = source "row data read from a group its leader no longer owns";
  for b: beat_t do
    assert !isundefined(groups[g].data[b].row) "row released with a beat missing";
    assert groups[g].data[b].row = entries[e].row & groups[g].data[b].beat = b "row released with another row's bytes";
  end;
  assert entries[source].tail.row = entries[e].row "row released with another row's tail";
end;

-- the oldest entry leaves, and every reference to a younger one moves down by one
procedure free_oldest();
var
  had_group: boolean;
  j: job_t;
begin
  had_group := !entries[0].follower;
  j := entries[0].job;
  if had_group then
    assert entries[0].group = 0 "beat space freed out of order";
    for g: group_t do
      if g + 1 < GROUPS then
        groups[g] := groups[g + 1];
      end;
    end;
    undefine groups[GROUPS - 1];
    used := used - 1;
  end;

  for e: entry_t do
    if e + 1 < ENTRIES then
      entries[e] := entries[e + 1];
    end;
  end;
  undefine entries[ENTRIES - 1];
  entries[ENTRIES - 1].state := FREE;
  live := live - 1;
  released := released - 1;
  consumed := consumed - 1;

  for e: entry_t do
    if e < live then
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
        if had_group then
          entries[e].group := entries[e].group - 1;
        end;
      end;
    end;
  end;
  for g: group_t do
    if g < used then
      groups[g].owner := groups[g].owner - 1;
    end;
  end;
  for i: id_t do
    for k: 0..PER_ID-1 do
      if k < fifos[i].count then
        assert fifos[i].items[k].entry != 0 "burst outstanding for a freed entry";
        fifos[i].items[k].entry := fifos[i].items[k].entry - 1;
      end;
    end;
  end;
  if window_valid then
    assert window_entry != 0 "window holds a freed leader";
    window_entry := window_entry - 1;
  end;

  -- an aborted job ends once its last row has drained
  if jobs[j] = ABORTED & !job_live(j) then
    jobs[j] := RUNNING;
  end;
end;

procedure free_entries();
begin
  for i: entry_t do
    if live > 0 & consumed > 0 then
      if isundefined(entries[0].youngest) then
        free_oldest();
      elsif entries[entries[0].youngest].state = CONSUMED then
        free_oldest();
      end;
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
  undefine groups;
  used := 0;

  undefine fifos;
  for i: id_t do
    fifos[i].count := 0;
  end;
  undefine ways;
  for w: way_t do
    ways[w].state := INVALID;
  end;
  lru := 0;
  undefine fill;
  fill.valid := false;

  window_valid := false;
  undefine window_row;
  undefine window_entry;

  for j: job_t do
    jobs[j] := RUNNING;
  end;
end;

-- issue one row, as a follower of the leader in the window or as a read whose beats
-- are looked up one by one, the missed beats forming one burst

ruleset r: row_t; j: job_t; id: id_t do
  rule "issue"
    jobs[j] = RUNNING & live < ENTRIES & issue_ready(r, id)
  ==>
  var
    e: entry_t;
    w: 0..WAYS;
    burst: burst_t;
    misses: 0..BEATS;
  begin
    e := live;
    undefine entries[e];
    entries[e].state := ALLOCATED;
    entries[e].row := r;
    entries[e].job := j;
    entries[e].failed := false;
    live := live + 1;

    if window_match(r) then
      entries[e].follower := true;
      entries[e].leader := window_entry;
      entries[window_entry].youngest := e;

    else
      entries[e].follower := false;
      entries[e].group := used;
      entries[e].arrived := 0;
      groups[used].owner := e;
      used := used + 1;
      window_valid := true;
      window_row := r;
      window_entry := e;

      undefine burst;
      for b: beat_t do
        burst.reserved[b] := false;
      end;
      misses := 0;
      for b: beat_t do
        w := lookup_hit(r, b);
        if w != WAYS then
          lru := (w + 1) % WAYS;
          write_beat(e, b, ways[w].data);
        else
          if misses = 0 then
            burst.first := b;
          end;
          misses := misses + 1;
          cover lookup_pending(r, b) "miss on a pending line";
          if !lookup_pending(r, b) then
            w := victim();
            if w != WAYS then
              ways[w].state := PENDING;
              ways[w].row := r;
              ways[w].beat := b;
              undefine ways[w].data;
              lru := (w + 1) % WAYS;
              burst.reserved[b] := true;
              burst.way[b] := w;
            end;
          end;
        end;
      end;
      cover misses = 1 "row split between a cache hit and a memory read";
      if misses > 0 then
        burst.entry := e;
        burst.row := r;
        burst.count := misses;
        burst.received := 0;
        fifos[id].items[fifos[id].count] := burst;
        fifos[id].count := fifos[id].count + 1;
      end;
    end;
  end;
end;

-- memory returns the next beat of the oldest burst on an ID, the IDs in any order, and every
-- beat waits for room in the fill queue whether it has a reservation or not

ruleset id: id_t; failed: boolean do
  rule "read beat"
    fifos[id].count > 0 & !fill.valid
  ==>
  var
    burst: burst_t;
    b: beat_t;
    d: datum_t;
  begin
    burst := fifos[id].items[0];
    b := burst.first + burst.received;
    cover exists i: id_t do fifos[i].count > 0 & fifos[i].items[0].entry < burst.entry end
      "beat returned ahead of an older row";
    d.row := burst.row;
    d.beat := b;
    if failed then
      entries[burst.entry].failed := true;
    end;
    write_beat(burst.entry, b, d);

    if burst.reserved[b] then
      fill.valid := true;
      fill.way := burst.way[b];
      fill.data := d;
      fill.failed := failed;
    end;

    if burst.received + 1 = burst.count then
      for k: 0..PER_ID-1 do
        if k + 1 < PER_ID then
          fifos[id].items[k] := fifos[id].items[k + 1];
        end;
      end;
      undefine fifos[id].items[PER_ID - 1];
      fifos[id].count := fifos[id].count - 1;
    else
      fifos[id].items[0].received := burst.received + 1;
    end;
  end;
end;

rule "fill"
  fill.valid
==>
begin
  assert ways[fill.way].state = PENDING "fill for a way that is not pending";
  assert ways[fill.way].row = fill.data.row & ways[fill.way].beat = fill.data.beat "fill for a way reserved for another line";
  if fill.failed then
    cover true "fill of a failed beat";
    undefine ways[fill.way];
    ways[fill.way].state := INVALID;
  else
    ways[fill.way].state := VALID;
    ways[fill.way].data := fill.data;
  end;
  undefine fill;
  fill.valid := false;
end;

-- release in issue order, a failed row under its own job's rule

rule "release"
  released < live
  & (entries[released].state = COMPLETE
     | (entries[released].state = ALLOCATED & entries[released].follower))
==>
var
  e: entry_t;
  source: entry_t;
begin
  e := released;
  source := source_of(e);
  if entries[e].follower then
    assert entries[source].state = RELEASED | entries[source].state = CONSUMED "follower released before its leader";
  end;

  if jobs[entries[e].job] = ABORTED then
    -- drained without reaching the datapath
  elsif entries[source].failed then
    cover entries[source].job != entries[e].job "follower shares the error of another job's leader";
    if entries[e].job = ABORT_RULE_JOB then
      jobs[entries[e].job] := ABORTED;
    end;
  else
    check_row(e);
  end;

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
var
  source: entry_t;
begin
  source := source_of(consumed);
  assert groups[entries[source].group].owner = source "unpack read a group its row no longer owns";
  entries[consumed].state := CONSUMED;
  consumed := consumed + 1;
  free_entries();
end;

-- software

ruleset j: job_t do
  rule "abort job"
    jobs[j] = RUNNING & job_live(j)
  ==>
  begin
    cover exists i: id_t do fifos[i].count > 0 end "abort with reads outstanding";
    jobs[j] := ABORTED;
  end;
end;

-- properties

invariant "beat groups owned by live reads"
  forall g: group_t do
    g < used -> (groups[g].owner < live & !entries[groups[g].owner].follower
                 & entries[groups[g].owner].group = g)
  end;

invariant "release order"
  forall e: entry_t do
    (e < released -> (entries[e].state = RELEASED | entries[e].state = CONSUMED))
    & (e >= released -> (entries[e].state != RELEASED & entries[e].state != CONSUMED))
  end;

invariant "no line stays pending once the port is idle"
  (live = 0 & !fill.valid) -> forall w: way_t do ways[w].state != PENDING end;

liveness "port drains"
  live = 0 & !fill.valid;
