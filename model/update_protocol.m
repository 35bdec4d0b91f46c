-- a row value is the set of occurrences folded into it, so that a lost, repeated, reordered or
-- misplaced update shows as a wrong set

-- the reorder buffer, the queues and the gradient ring are kept oldest first and shifted as they
-- free, so that states differing only in ring position are one state

const
  OCCURRENCES: 5;
  BAGS: 2;
  DESTINATIONS: 2;
  ENTRIES: 3;
  CLOSING: 2;
  GRADIENT_SLOTS: 1;

type
  row_t: scalarset(3);
  occurrence_t: 0..OCCURRENCES-1;
  taken_t: 0..OCCURRENCES;
  bag_t: 0..BAGS-1;
  destination_t: 0..DESTINATIONS-1;
  entry_t: 0..ENTRIES-1;
  entry_count_t: 0..ENTRIES;
  closing_t: 0..CLOSING-1;
  closing_count_t: 0..CLOSING;
  gradient_t: 0..GRADIENT_SLOTS-1;
  gradient_count_t: 0..GRADIENT_SLOTS;

  value_t: array [occurrence_t] of boolean;

  occurrence_rec_t: record
    row: row_t;
    bag: bag_t;
    last: boolean;
  end;

  fate_t: enum { UNDECIDED, APPLIED, DROPPED };

  -- update table
  destination_rec_t: record
    open: boolean;
    row: row_t;
    in_flight: taken_t;
    rank: destination_t;
  end;

  -- gradient buffer, one slot per bag, claimed and freed in bag order
  gradient_rec_t: record
    bag: bag_t;
    loaded: boolean;
    failed: boolean;
  end;

  kind_t: enum { GRADIENT, OPEN, JOIN };

  entry_rec_t: record
    kind: kind_t;
    occurrence: occurrence_t;
    bag: bag_t;
    row: row_t;
    destination: destination_t;
    complete: boolean;
    failed: boolean;
    value: value_t;
  end;

  -- memory side, tagged by occurrence for rows and by bag for gradients
  read_rec_t: record
    gradient: boolean;
    occurrence: occurrence_t;
    bag: bag_t;
    row: row_t;
  end;

  write_rec_t: record
    row: row_t;
    value: value_t;
  end;

  close_rec_t: record
    destination: destination_t;
    row: row_t;
  end;

  done_rec_t: record
    destination: destination_t;
    bag_end: boolean;
  end;

  accumulator_rec_t: record
    value: value_t;
    failed: boolean;
  end;

var
  memory: array [row_t] of value_t;

  -- index stream as taken so far
  stream: array [occurrence_t] of occurrence_rec_t;
  fate: array [occurrence_t] of fate_t;
  taken: taken_t;
  bags_started: 0..BAGS;
  bag_open: boolean;
  pending: boolean;
  gradient_needed: boolean;
  stream_ended: boolean;
  aborted: boolean;

  destinations: array [destination_t] of destination_rec_t;
  closing: array [closing_t] of row_t;
  closing_count: closing_count_t;
  gradients: array [gradient_t] of gradient_rec_t;
  gradient_count: gradient_count_t;

  entries: array [entry_t] of entry_rec_t;
  entry_count: entry_count_t;

  reads: array [entry_t] of read_rec_t;
  read_count: entry_count_t;
  writes: array [closing_t] of write_rec_t;
  write_count: closing_count_t;

  closes: array [closing_t] of close_rec_t;
  close_count: closing_count_t;
  dones: array [occurrence_t] of done_rec_t;
  done_count: taken_t;

  accumulators: array [destination_t] of accumulator_rec_t;

-- lookups

function open_destination(r: row_t): 0..DESTINATIONS;
begin
  for d: destination_t do
    if destinations[d].open then
      if destinations[d].row = r then
        return d;
      end;
    end;
  end;
  return DESTINATIONS;
end;

function free_destination(): 0..DESTINATIONS;
begin
  for d: destination_t do
    if !destinations[d].open then
      return d;
    end;
  end;
  return DESTINATIONS;
end;

function is_closing(r: row_t): boolean;
begin
  return exists c: closing_t do c < closing_count & closing[c] = r end;
end;

function reading(r: row_t): boolean;
begin
  return exists k: entry_t do k < read_count & !reads[k].gradient & reads[k].row = r end;
end;

function writing(r: row_t): boolean;
begin
  return exists k: closing_t do k < write_count & writes[k].row = r end;
end;

function close_queued(d: destination_t): boolean;
begin
  return exists k: closing_t do k < close_count & closes[k].destination = d end;
end;

function steps_of(d: destination_t): taken_t;
var
  count: taken_t;
begin
  count := 0;
  for e: entry_t do
    if e < entry_count then
      if entries[e].kind != GRADIENT then
        if entries[e].destination = d then
          count := count + 1;
        end;
      end;
    end;
  end;
  for k: occurrence_t do
    if k < done_count then
      if dones[k].destination = d then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

function current(): occurrence_t;
begin
  return taken - 1;
end;

-- the least recently joined destination among the idle ones
function victim(): 0..DESTINATIONS;
var
  found: 0..DESTINATIONS;
begin
  found := DESTINATIONS;
  for d: destination_t do
    if destinations[d].open & destinations[d].in_flight = 0 then
      if found = DESTINATIONS then
        found := d;
      elsif destinations[d].rank > destinations[found].rank then
        found := d;
      end;
    end;
  end;
  return found;
end;

function gradient_of(b: bag_t): 0..GRADIENT_SLOTS;
begin
  for g: gradient_t do
    if g < gradient_count then
      if gradients[g].bag = b then
        return g;
      end;
    end;
  end;
  return GRADIENT_SLOTS;
end;

function port_idle(): boolean;
begin
  return entry_count = 0 & read_count = 0 & write_count = 0 & close_count = 0 & done_count = 0
         & closing_count = 0 & gradient_count = 0
         & forall d: destination_t do !destinations[d].open end;
end;

-- update table actions

procedure touch(d: destination_t);
var
  old: destination_t;
begin
  if destinations[d].open then
    old := destinations[d].rank;
  else
    old := DESTINATIONS - 1;
  end;
  for e: destination_t do
    if e != d & destinations[e].open then
      if destinations[e].rank <= old then
        destinations[e].rank := destinations[e].rank + 1;
      end;
    end;
  end;
  destinations[d].rank := 0;
end;

procedure push_entry(k: kind_t; d: destination_t; complete: boolean);
var
  p: occurrence_t;
begin
  p := current();
  undefine entries[entry_count];
  entries[entry_count].kind := k;
  entries[entry_count].occurrence := p;
  entries[entry_count].bag := stream[p].bag;
  entries[entry_count].complete := complete;
  entries[entry_count].failed := false;
  if k != GRADIENT then
    entries[entry_count].row := stream[p].row;
    entries[entry_count].destination := d;
  end;
  entry_count := entry_count + 1;
end;

procedure issue_read(gradient: boolean);
var
  p: occurrence_t;
begin
  p := current();
  undefine reads[read_count];
  reads[read_count].gradient := gradient;
  if gradient then
    reads[read_count].bag := stream[p].bag;
  else
    assert !writing(stream[p].row) "row read while its write is outstanding";
    reads[read_count].occurrence := p;
    reads[read_count].row := stream[p].row;
  end;
  read_count := read_count + 1;
end;

procedure close(d: destination_t);
begin
  assert destinations[d].in_flight = 0 "destination closed with steps in flight";
  closing[closing_count] := destinations[d].row;
  closing_count := closing_count + 1;
  closes[close_count].destination := d;
  closes[close_count].row := destinations[d].row;
  close_count := close_count + 1;
  undefine destinations[d];
  destinations[d].open := false;
end;

procedure written(r: row_t);
var
  found: boolean;
begin
  found := false;
  for c: closing_t do
    if c < closing_count & !found then
      if closing[c] = r then
        found := true;
      end;
    end;
    if found then
      if c + 1 < closing_count then
        closing[c] := closing[c + 1];
      else
        undefine closing[c];
      end;
    end;
  end;
  assert found "write response for a row that is not closing";
  closing_count := closing_count - 1;
end;

-- reduction datapath

procedure apply(p: occurrence_t; d: destination_t);
var
  r: row_t;
  g: 0..GRADIENT_SLOTS;
begin
  r := stream[p].row;
  g := gradient_of(stream[p].bag);
  assert g != GRADIENT_SLOTS "step of a bag whose gradient slot is free";
  assert gradients[g].loaded "step ahead of its gradient load";
  assert fate[p] = UNDECIDED "update applied twice";

  if accumulators[d].failed | gradients[g].failed then
    fate[p] := DROPPED;
  else
    for q: occurrence_t do
      if q < p & stream[q].row = r then
        assert fate[q] != UNDECIDED "update applied ahead of an older one of its row";
        assert accumulators[d].value[q] = (fate[q] = APPLIED) "update applied to a value that lacks an older update";
      else
        assert !accumulators[d].value[q] "update applied to another row's value or a later one";
      end;
    end;
    accumulators[d].value[p] := true;
    fate[p] := APPLIED;
  end;
end;

startstate
begin
  for r: row_t do
    for q: occurrence_t do
      memory[r][q] := false;
    end;
  end;

  undefine stream;
  for q: occurrence_t do
    fate[q] := UNDECIDED;
  end;
  taken := 0;
  bags_started := 0;
  bag_open := false;
  pending := false;
  gradient_needed := false;
  stream_ended := false;
  aborted := false;

  undefine destinations;
  for d: destination_t do
    destinations[d].open := false;
  end;
  undefine closing;
  closing_count := 0;
  undefine gradients;
  gradient_count := 0;
  undefine entries;
  entry_count := 0;
  undefine reads;
  read_count := 0;
  undefine writes;
  write_count := 0;
  undefine closes;
  close_count := 0;
  undefine dones;
  done_count := 0;
  undefine accumulators;
end;

-- index stream, one occurrence at a time in index order, bags never empty

ruleset r: row_t; last: boolean do
  rule "take occurrence"
    !aborted & !stream_ended & !pending & taken < OCCURRENCES
    & (bag_open | bags_started < BAGS)
    & (last | taken + 1 < OCCURRENCES)
  ==>
  begin
    if !bag_open then
      bag_open := true;
      bags_started := bags_started + 1;
      gradient_needed := true;
    end;
    stream[taken].row := r;
    stream[taken].bag := bags_started - 1;
    stream[taken].last := last;
    taken := taken + 1;
    pending := true;
    if last then
      bag_open := false;
    end;
  end;
end;

rule "end of stream"
  !aborted & !stream_ended & !pending & !bag_open & bags_started > 0
==>
begin
  stream_ended := true;
end;

-- front end

rule "load gradient"
  !aborted & pending & gradient_needed & gradient_count < GRADIENT_SLOTS & entry_count < ENTRIES
==>
begin
  gradients[gradient_count].bag := stream[current()].bag;
  gradients[gradient_count].loaded := false;
  gradients[gradient_count].failed := false;
  gradient_count := gradient_count + 1;
  push_entry(GRADIENT, 0, false);
  issue_read(true);
  gradient_needed := false;
end;

rule "join"
  !aborted & pending & !gradient_needed & entry_count < ENTRIES
  & open_destination(stream[current()].row) != DESTINATIONS
==>
var
  d: destination_t;
begin
  d := open_destination(stream[current()].row);
  cover destinations[d].in_flight = 0 "join of an idle destination";
  push_entry(JOIN, d, true);
  destinations[d].in_flight := destinations[d].in_flight + 1;
  touch(d);
  pending := false;
end;

rule "open"
  !aborted & pending & !gradient_needed & entry_count < ENTRIES
  & open_destination(stream[current()].row) = DESTINATIONS
  & !is_closing(stream[current()].row)
  & free_destination() != DESTINATIONS
==>
var
  d: destination_t;
begin
  d := free_destination();
  cover exists q: occurrence_t do q < current() & stream[q].row = stream[current()].row end
    "row opened again after its write";
  touch(d);
  destinations[d].open := true;
  destinations[d].row := stream[current()].row;
  destinations[d].in_flight := 1;
  push_entry(OPEN, d, false);
  issue_read(false);
  pending := false;
end;

rule "close for room"
  !aborted & pending & !gradient_needed
  & open_destination(stream[current()].row) = DESTINATIONS
  & !is_closing(stream[current()].row)
  & free_destination() = DESTINATIONS
  & victim() != DESTINATIONS
  & closing_count < CLOSING
==>
begin
  close(victim());
end;

ruleset d: destination_t do
  rule "close at end of stream"
    !aborted & stream_ended & destinations[d].open & destinations[d].in_flight = 0
    & closing_count < CLOSING
  ==>
  begin
    close(d);
  end;

  rule "drop after abort"
    aborted & destinations[d].open & destinations[d].in_flight = 0
  ==>
  begin
    undefine destinations[d];
    destinations[d].open := false;
  end;
end;

-- An abort can leave a bag whose last occurrence never issues, so no done pulse frees its
-- gradient slot. The slots of an aborted job are freed once its entries and pulses have drained.
rule "free gradients after abort"
  aborted & gradient_count > 0 & entry_count = 0 & done_count = 0
==>
begin
  undefine gradients;
  gradient_count := 0;
end;

rule "occurrence done"
  done_count > 0
==>
var
  d: destination_t;
begin
  d := dones[0].destination;
  assert destinations[d].open & destinations[d].in_flight > 0 "done pulse for an idle destination";
  destinations[d].in_flight := destinations[d].in_flight - 1;
  if dones[0].bag_end & !aborted then
    assert gradient_count > 0 & gradients[0].loaded "bag end without a loaded gradient slot";
    for g: gradient_t do
      if g + 1 < gradient_count then
        gradients[g] := gradients[g + 1];
      end;
    end;
    undefine gradients[gradient_count - 1];
    gradient_count := gradient_count - 1;
  end;
  for k: occurrence_t do
    if k + 1 < done_count then
      dones[k] := dones[k + 1];
    end;
  end;
  undefine dones[done_count - 1];
  done_count := done_count - 1;
end;

-- memory answers reads in any order, each with or without an error, and writes in any order

ruleset k: entry_t; failed: boolean do
  rule "read response"
    k < read_count
  ==>
  var
    found: boolean;
  begin
    cover k > 0 "read answered ahead of an older one";
    found := false;
    for e: entry_t do
      if e < entry_count & !found then
        if reads[k].gradient then
          found := entries[e].kind = GRADIENT & entries[e].bag = reads[k].bag;
        else
          found := entries[e].kind = OPEN & entries[e].occurrence = reads[k].occurrence;
        end;
        if found then
          assert !entries[e].complete "read response for an entry that has its data";
          entries[e].complete := true;
          entries[e].failed := failed;
          if !failed & !reads[k].gradient then
            entries[e].value := memory[reads[k].row];
          end;
        end;
      end;
    end;
    assert found "read response for no entry";

    for j: entry_t do
      if j >= k & j + 1 < read_count then
        reads[j] := reads[j + 1];
      end;
    end;
    undefine reads[read_count - 1];
    read_count := read_count - 1;
  end;
end;

ruleset k: closing_t do
  rule "write response"
    k < write_count
  ==>
  begin
    cover k > 0 "write answered ahead of an older one";
    memory[writes[k].row] := writes[k].value;
    written(writes[k].row);
    for j: closing_t do
      if j >= k & j + 1 < write_count then
        writes[j] := writes[j + 1];
      end;
    end;
    undefine writes[write_count - 1];
    write_count := write_count - 1;
  end;
end;

-- release in issue order into the datapath. A step of a destination whose drain has not yet read
-- its words waits, because the words now belong to the new row.

rule "release"
  entry_count > 0 & entries[0].complete
  & (entries[0].kind = GRADIENT | !close_queued(entries[0].destination))
==>
var
  e: entry_rec_t;
  g: 0..GRADIENT_SLOTS;
begin
  e := entries[0];
  for j: entry_t do
    if j + 1 < entry_count then
      entries[j] := entries[j + 1];
    end;
  end;
  undefine entries[entry_count - 1];
  entry_count := entry_count - 1;

  if e.kind = GRADIENT then
    g := gradient_of(e.bag);
    assert g != GRADIENT_SLOTS & !gradients[g].loaded "gradient load for a slot that is not waiting";
    gradients[g].loaded := true;
    gradients[g].failed := e.failed;
    cover e.failed & !aborted "gradient read error";
  else
    assert destinations[e.destination].open & destinations[e.destination].row = e.row
      "step for a destination that holds another row";
    if !aborted then
      if e.kind = OPEN then
        accumulators[e.destination].failed := e.failed;
        if e.failed then
          undefine accumulators[e.destination].value;
        else
          accumulators[e.destination].value := e.value;
        end;
      end;
      cover e.kind = JOIN & accumulators[e.destination].failed "join of a failed destination";
      apply(e.occurrence, e.destination);
    end;
    dones[done_count].destination := e.destination;
    dones[done_count].bag_end := stream[e.occurrence].last;
    done_count := done_count + 1;
  end;
end;

-- drain and row writer. A failed destination, or any row after an abort, is reported written
-- without a write.

rule "drain"
  close_count > 0
==>
var
  d: destination_t;
  r: row_t;
begin
  d := closes[0].destination;
  r := closes[0].row;
  if aborted | accumulators[d].failed then
    cover aborted & !accumulators[d].failed "closed row dropped by an abort";
    written(r);
  else
    assert !writing(r) "second write of a row while one is outstanding";
    assert !reading(r) "row written while a read of it is outstanding";
    writes[write_count].row := r;
    writes[write_count].value := accumulators[d].value;
    write_count := write_count + 1;
  end;
  for k: closing_t do
    if k + 1 < close_count then
      closes[k] := closes[k + 1];
    end;
  end;
  undefine closes[close_count - 1];
  close_count := close_count - 1;
end;

-- software

rule "abort"
  !aborted & taken > 0 & !port_idle()
==>
begin
  cover write_count > 0 "abort with a row write outstanding";
  aborted := true;
  pending := false;
  gradient_needed := false;
end;

-- Every rule but this one moves the job forward, so a state with nothing enabled is a deadlock.
-- The next job starts from a clean memory, because jobs are independent here.
rule "job done"
  (stream_ended | aborted) & !pending & port_idle()
==>
begin
  for r: row_t do
    for q: occurrence_t do
      if memory[r][q] then
        assert q < taken & stream[q].row = r & fate[q] = APPLIED "row holds an update that was not applied";
      end;
    end;
  end;
  if aborted then
    for r: row_t do
      for q: occurrence_t do
        for o: occurrence_t do
          if memory[r][q] & o < q & stream[o].row = r & fate[o] = APPLIED then
            assert memory[r][o] "row after an abort holds more than a prefix of its updates";
          end;
        end;
      end;
    end;
  else
    for q: occurrence_t do
      if q < taken then
        assert fate[q] != UNDECIDED "update never applied";
        if fate[q] = APPLIED then
          assert memory[stream[q].row][q] "applied update missing from memory";
        end;
      end;
    end;
  end;
  cover !aborted & exists q: occurrence_t do q < taken & fate[q] = DROPPED end "job completed with dropped updates";
  cover aborted & exists r: row_t do exists q: occurrence_t do memory[r][q] end end
    "aborted job left a written row";

  for r: row_t do
    for q: occurrence_t do
      memory[r][q] := false;
    end;
  end;
  undefine stream;
  for q: occurrence_t do
    fate[q] := UNDECIDED;
  end;
  taken := 0;
  bags_started := 0;
  bag_open := false;
  stream_ended := false;
  aborted := false;
  undefine accumulators;
end;

-- properties

invariant "steps in flight counted"
  forall d: destination_t do
    destinations[d].open -> destinations[d].in_flight = steps_of(d)
  end;

invariant "a row is open or closing, never both"
  forall c: closing_t do
    c < closing_count -> open_destination(closing[c]) = DESTINATIONS
  end;
