-- a value names the last run applied to a row or a momentum, by the run's first position, and
-- every step checks the value it starts from, so a run that is lost, repeated, reordered or
-- applied to another row fails where it is applied

-- the reorder buffer and the queues are kept oldest first and shifted as they free, so that
-- states differing only in ring position are one state

const
  POSITIONS: 4;
  DESTINATIONS: 2;
  ENTRIES: 4;
  CLOSING: 2;
  WRITES: 4;
  NONE: POSITIONS;
  POISON: POSITIONS + 1;

type
  row_t: scalarset(2);
  position_t: 0..POSITIONS-1;
  position_count_t: 0..POSITIONS;
  value_t: 0..POSITIONS+1;
  destination_t: 0..DESTINATIONS-1;
  destination_count_t: 0..DESTINATIONS;
  entry_t: 0..ENTRIES-1;
  entry_count_t: 0..ENTRIES;
  closing_t: 0..CLOSING-1;
  closing_count_t: 0..CLOSING;
  write_t: 0..WRITES-1;
  write_count_t: 0..WRITES;

  position_rec_t: record
    row: row_t;
    first: position_t;
    last: boolean;
  end;

  fate_t: enum { UNDECIDED, APPLIED, DROPPED };
  run_fate_t: enum { RUN_UNDECIDED, STEPPED, UNCHANGED };

  -- update table in run mode
  destination_state_t: enum { FREE, OPEN, CLOSED };

  destination_rec_t: record
    state: destination_state_t;
    run: position_t;
    row: row_t;
    in_flight: position_count_t;
    failed: boolean;
    sum: value_t;
    parked: value_t;
    momentum: value_t;
  end;

  closing_rec_t: record
    row: row_t;
    started: boolean;
    momentum_waiting: boolean;
    momentum: value_t;
    outstanding: 0..2;
  end;

  kind_t: enum { MOMENTUM, ROW, GRADIENT };

  -- a reorder-buffer entry and its read, outstanding until complete
  entry_rec_t: record
    kind: kind_t;
    position: position_t;
    destination: destination_t;
    complete: boolean;
    failed: boolean;
    value: value_t;
  end;

  write_rec_t: record
    kind: kind_t;
    row: row_t;
    value: value_t;
  end;

  neighbour_phase_t: enum { NEIGHBOUR_IDLE, NEIGHBOUR_READING, NEIGHBOUR_WRITING, NEIGHBOUR_DONE };

var
  -- the rows of this port share one row beat and one momentum beat, and the momentum beat also
  -- holds the momentum of a row of the other port
  row_memory: array [row_t] of value_t;
  momentum_memory: array [row_t] of value_t;
  neighbour_momentum: value_t;
  neighbour_phase: neighbour_phase_t;

  stream: array [position_t] of position_rec_t;
  fate: array [position_t] of fate_t;
  run_fate: array [position_t] of run_fate_t;
  taken: position_count_t;
  pending: boolean;
  stream_ended: boolean;
  abortable: boolean;
  aborted: boolean;

  destinations: array [destination_t] of destination_rec_t;
  closes: array [destination_t] of destination_t;
  close_count: destination_count_t;
  closing: array [closing_t] of closing_rec_t;
  closing_count: closing_count_t;

  entries: array [entry_t] of entry_rec_t;
  entry_count: entry_count_t;
  writes: array [write_t] of write_rec_t;
  write_count: write_count_t;

-- lookups

function current(): position_t;
begin
  return taken - 1;
end;

function row_of(p: position_t): row_t;
begin
  return stream[p].row;
end;

function free_destination(): destination_count_t;
begin
  for d: destination_t do
    if destinations[d].state = FREE then
      return d;
    end;
  end;
  return DESTINATIONS;
end;

function open_destination(r: row_t): destination_count_t;
begin
  for d: destination_t do
    if destinations[d].state = OPEN & destinations[d].row = r then
      return d;
    end;
  end;
  return DESTINATIONS;
end;

function closing_of(r: row_t): closing_count_t;
begin
  for c: closing_t do
    if c < closing_count then
      if closing[c].row = r then
        return c;
      end;
    end;
  end;
  return CLOSING;
end;

function reading(k: kind_t; r: row_t): boolean;
begin
  return exists e: entry_t do
    e < entry_count & !entries[e].complete & entries[e].kind = k & row_of(entries[e].position) = r
  end;
end;

function writing(k: kind_t; r: row_t): boolean;
begin
  return exists w: write_t do w < write_count & writes[w].kind = k & writes[w].row = r end;
end;

function entries_of(d: destination_t): position_count_t;
var
  count: position_count_t;
begin
  count := 0;
  for e: entry_t do
    if e < entry_count then
      if entries[e].destination = d then
        count := count + 1;
      end;
    end;
  end;
  return count;
end;

-- the last earlier position of the run that contributed, NONE if none
function contributed_before(p: position_t): value_t;
var
  found: value_t;
begin
  found := NONE;
  for q: position_t do
    if q >= stream[p].first & q < p & fate[q] = APPLIED then
      found := q;
    end;
  end;
  return found;
end;

function contributed_in(run: position_t): value_t;
var
  found: value_t;
begin
  found := NONE;
  for q: position_t do
    if q < taken & stream[q].first = run & fate[q] = APPLIED then
      found := q;
    end;
  end;
  return found;
end;

-- the last earlier run of the row that stepped, NONE if none
function stepped_before(run: position_t): value_t;
var
  found: value_t;
begin
  found := NONE;
  for q: position_t do
    if q < run & q < taken & stream[q].first = q & row_of(q) = row_of(run)
       & run_fate[q] = STEPPED then
      found := q;
    end;
  end;
  return found;
end;

function stepped_last(r: row_t): value_t;
var
  found: value_t;
begin
  found := NONE;
  for q: position_t do
    if q < taken & stream[q].first = q & row_of(q) = r & run_fate[q] = STEPPED then
      found := q;
    end;
  end;
  return found;
end;

function port_idle(): boolean;
begin
  return entry_count = 0 & write_count = 0 & close_count = 0 & closing_count = 0
         & forall d: destination_t do destinations[d].state = FREE end;
end;

-- update table actions

procedure push_entry(k: kind_t; d: destination_t);
begin
  undefine entries[entry_count];
  entries[entry_count].kind := k;
  entries[entry_count].position := current();
  entries[entry_count].destination := d;
  entries[entry_count].complete := false;
  entries[entry_count].failed := false;
  entry_count := entry_count + 1;
  destinations[d].in_flight := destinations[d].in_flight + 1;
end;

procedure claim_closing(r: row_t);
begin
  undefine closing[closing_count];
  closing[closing_count].row := r;
  closing[closing_count].started := false;
  closing[closing_count].momentum_waiting := false;
  closing[closing_count].outstanding := 0;
  closing_count := closing_count + 1;
end;

procedure free_closing(c: closing_t);
begin
  for k: closing_t do
    if k >= c & k + 1 < closing_count then
      closing[k] := closing[k + 1];
    end;
  end;
  undefine closing[closing_count - 1];
  closing_count := closing_count - 1;
end;

-- the run's last position closes its destination, and the row is closing from here until the
-- last write response of the run
procedure close(d: destination_t);
begin
  destinations[d].state := CLOSED;
  closes[close_count] := d;
  close_count := close_count + 1;
  claim_closing(destinations[d].row);
end;

procedure free_destination_record(d: destination_t);
begin
  undefine destinations[d];
  destinations[d].state := FREE;
  destinations[d].in_flight := 0;
end;

procedure pop_close(k: destination_t);
begin
  for j: destination_t do
    if j >= k & j + 1 < close_count then
      closes[j] := closes[j + 1];
    end;
  end;
  undefine closes[close_count - 1];
  close_count := close_count - 1;
end;

procedure issue_write(k: kind_t; r: row_t; v: value_t);
begin
  assert !writing(k, r) "second write of the same bytes while one is outstanding";
  assert !reading(k, r) "write of bytes that a read has outstanding";
  writes[write_count].kind := k;
  writes[write_count].row := r;
  writes[write_count].value := v;
  write_count := write_count + 1;
end;

-- Software may abort only a job chosen as abortable at its start, so that a job that no abort
-- rescues shows a deadlock as a state with no rule enabled.

ruleset may_abort: boolean do
  startstate
  begin
    abortable := may_abort;
    for r: row_t do
      row_memory[r] := NONE;
      momentum_memory[r] := NONE;
    end;
    neighbour_momentum := NONE;
    neighbour_phase := NEIGHBOUR_IDLE;

    undefine stream;
    for p: position_t do
      fate[p] := UNDECIDED;
      run_fate[p] := RUN_UNDECIDED;
    end;
    taken := 0;
    pending := false;
    stream_ended := false;
    aborted := false;

    undefine destinations;
    for d: destination_t do
      destinations[d].state := FREE;
      destinations[d].in_flight := 0;
    end;
    undefine closes;
    close_count := 0;
    undefine closing;
    closing_count := 0;
    undefine entries;
    entry_count := 0;
    undefine writes;
    write_count := 0;
  end;
end;

-- the stream, one position at a time, each run whole and its last position marked

ruleset r: row_t; last: boolean do
  rule "take position"
    !aborted & !stream_ended & !pending & taken < POSITIONS
    & (last | taken + 1 < POSITIONS)
    & (taken = 0 | stream[taken - 1].last | stream[taken - 1].row = r)
  ==>
  begin
    stream[taken].row := r;
    if taken = 0 then
      stream[taken].first := taken;
    elsif stream[taken - 1].last then
      stream[taken].first := taken;
    else
      stream[taken].first := stream[taken - 1].first;
    end;
    stream[taken].last := last;
    taken := taken + 1;
    pending := true;
  end;
end;

rule "end of stream"
  !aborted & !stream_ended & !pending & taken > 0 & stream[taken - 1].last
==>
begin
  stream_ended := true;
end;

-- front end. A run's first position never joins, and waits while its row is closing.

rule "start run"
  !aborted & pending & stream[current()].first = current()
  & closing_of(row_of(current())) = CLOSING
  & free_destination() != DESTINATIONS
  & entry_count + 3 <= ENTRIES
  & (!stream[current()].last | closing_count < CLOSING)
==>
var
  d: destination_t;
  r: row_t;
begin
  d := free_destination();
  r := row_of(current());
  assert open_destination(r) = DESTINATIONS "run starts while its row is open";
  assert !writing(ROW, r) & !writing(MOMENTUM, r)
    "row or momentum read while its write is outstanding";
  cover exists q: position_t do q < current() & row_of(q) = r end "row read again for a later run";

  undefine destinations[d];
  destinations[d].state := OPEN;
  destinations[d].run := current();
  destinations[d].row := r;
  destinations[d].in_flight := 0;
  destinations[d].failed := false;
  destinations[d].sum := NONE;
  push_entry(MOMENTUM, d);
  push_entry(ROW, d);
  push_entry(GRADIENT, d);
  if stream[current()].last then
    close(d);
  end;
  pending := false;
end;

rule "continue run"
  !aborted & pending & stream[current()].first != current()
  & entry_count < ENTRIES
  & (!stream[current()].last | closing_count < CLOSING)
==>
var
  d: destination_count_t;
begin
  d := open_destination(row_of(current()));
  assert d != DESTINATIONS "position of a run whose destination is not open";
  assert destinations[d].run = stream[current()].first "position joins another run";
  push_entry(GRADIENT, d);
  if stream[current()].last then
    cover destinations[d].in_flight > 1 "run closed with steps in flight";
    close(d);
  end;
  pending := false;
end;

-- memory answers reads in any order, each with or without an error. A read returns the whole
-- beat, and the bytes of other rows under an outstanding write are discarded.

ruleset e: entry_t; failed: boolean do
  rule "read response"
    e < entry_count & !entries[e].complete
  ==>
  var
    r: row_t;
  begin
    cover e > 0 & !entries[0].complete "read answered ahead of an older one";
    cover entries[e].kind = MOMENTUM
          & exists w: write_t do w < write_count & writes[w].kind = MOMENTUM end
      "momentum read beside an outstanding momentum write in its beat";
    cover entries[e].kind = ROW & exists w: write_t do w < write_count & writes[w].kind = ROW end
      "row read beside an outstanding row write in its beat";
    r := row_of(entries[e].position);
    entries[e].complete := true;
    entries[e].failed := failed;
    if !failed then
      if entries[e].kind = ROW then
        entries[e].value := row_memory[r];
      elsif entries[e].kind = MOMENTUM then
        entries[e].value := momentum_memory[r];
      end;
    end;
  end;
end;

ruleset w: write_t do
  rule "write response"
    w < write_count
  ==>
  var
    c: closing_count_t;
  begin
    cover w > 0 "write answered ahead of an older one";
    if writes[w].kind = ROW then
      row_memory[writes[w].row] := writes[w].value;
    else
      momentum_memory[writes[w].row] := writes[w].value;
    end;

    c := closing_of(writes[w].row);
    assert c != CLOSING & closing[c].outstanding > 0 "write response for a row that is not closing";
    closing[c].outstanding := closing[c].outstanding - 1;
    if closing[c].outstanding = 0 & !closing[c].momentum_waiting then
      free_closing(c);
    end;

    for k: write_t do
      if k >= w & k + 1 < write_count then
        writes[k] := writes[k + 1];
      end;
    end;
    undefine writes[write_count - 1];
    write_count := write_count - 1;
  end;
end;

-- release in issue order. The momentum goes to the destination's register, the row is parked,
-- and a gradient becomes a step on the run's sum unless its read or the run failed.

rule "release"
  entry_count > 0 & entries[0].complete
==>
var
  e: entry_rec_t;
  d: destination_t;
begin
  e := entries[0];
  d := e.destination;
  for k: entry_t do
    if k + 1 < entry_count then
      entries[k] := entries[k + 1];
    end;
  end;
  undefine entries[entry_count - 1];
  entry_count := entry_count - 1;

  assert destinations[d].state != FREE & destinations[d].run = stream[e.position].first
    "step for a destination that holds another run";
  destinations[d].in_flight := destinations[d].in_flight - 1;
  if !aborted then
    if e.kind = MOMENTUM then
      destinations[d].failed := e.failed;
      if !e.failed then
        destinations[d].momentum := e.value;
      end;
    elsif e.kind = ROW then
      destinations[d].failed := destinations[d].failed | e.failed;
      if !e.failed then
        destinations[d].parked := e.value;
      end;
    else
      assert fate[e.position] = UNDECIDED "position applied twice";
      if e.failed | destinations[d].failed then
        cover e.failed & !destinations[d].failed "gradient read error";
        fate[e.position] := DROPPED;
      else
        assert forall q: position_t do
                 (q >= stream[e.position].first & q < e.position) -> fate[q] != UNDECIDED
               end
          "step applied ahead of an older position of its run";
        assert destinations[d].sum = contributed_before(e.position)
          "step applied to a sum that lacks an older step or holds another one";
        destinations[d].sum := e.position;
        fate[e.position] := APPLIED;
      end;
    end;
    if destinations[d].failed then
      undefine destinations[d].momentum;
      undefine destinations[d].parked;
    end;
  end;
end;

-- optimizer and drain, in close order once the run's last step is written. The row write is
-- issued and the momentum waits in the closing entry.

rule "optimize and drain"
  !aborted & close_count > 0 & destinations[closes[0]].in_flight = 0
  & !destinations[closes[0]].failed & destinations[closes[0]].sum != NONE
==>
var
  d: destination_t;
  run: position_t;
  r: row_t;
  c: closing_count_t;
begin
  d := closes[0];
  run := destinations[d].run;
  r := destinations[d].row;
  c := closing_of(r);
  assert c != CLOSING & !closing[c].started "closed run without its closing entry";
  assert destinations[d].state = CLOSED "optimizer took a destination that is not closed";
  assert run_fate[run] = RUN_UNDECIDED "run stepped twice";
  assert forall q: position_t do
           (q >= run & q < taken & stream[q].first = run) -> fate[q] != UNDECIDED
         end
    "optimizer ahead of a step of its run";
  assert destinations[d].sum = contributed_in(run)
    "sum lacks a step of its run or holds another one";
  assert forall q: position_t do
           (q < run & stream[q].first = q & row_of(q) = r) -> run_fate[q] != RUN_UNDECIDED
         end
    "run stepped ahead of an older run of its row";
  assert destinations[d].parked = stepped_before(run)
    "row read lacks an older run or holds another one";
  assert destinations[d].momentum = stepped_before(run)
    "momentum read lacks an older run or holds another one";

  run_fate[run] := STEPPED;
  issue_write(ROW, r, run);
  closing[c].started := true;
  closing[c].outstanding := 1;
  closing[c].momentum_waiting := true;
  closing[c].momentum := run;
  pop_close(0);
  free_destination_record(d);
end;

-- A failed run, a run with no contributing position and every closed run after an abort free
-- their entries without a write, in any order once their last step is written.

ruleset k: destination_t do
  rule "close without a write"
    k < close_count & destinations[closes[k]].in_flight = 0
    & (aborted | destinations[closes[k]].failed | destinations[closes[k]].sum = NONE)
  ==>
  var
    d: destination_t;
    c: closing_count_t;
  begin
    d := closes[k];
    c := closing_of(destinations[d].row);
    assert c != CLOSING & !closing[c].started "closed run without its closing entry";
    if !aborted then
      assert run_fate[destinations[d].run] = RUN_UNDECIDED "run decided twice";
      cover destinations[d].failed "run failed by its row or momentum read";
      cover !destinations[d].failed "run with no contributing position";
      cover k > 0 "unchanged run freed ahead of an older close";
      run_fate[destinations[d].run] := UNCHANGED;
    end;
    free_closing(c);
    pop_close(k);
    free_destination_record(d);
  end;
end;

-- a run's momentum write follows its row write, after an abort as well

ruleset c: closing_t do
  rule "momentum write"
    c < closing_count & closing[c].momentum_waiting
  ==>
  begin
    cover aborted "momentum write issued after an abort";
    issue_write(MOMENTUM, closing[c].row, closing[c].momentum);
    closing[c].outstanding := closing[c].outstanding + 1;
    closing[c].momentum_waiting := false;
    undefine closing[c].momentum;
  end;
end;

-- after an abort, open destinations are dropped once their reads have drained

ruleset d: destination_t do
  rule "drop after abort"
    aborted & destinations[d].state = OPEN & destinations[d].in_flight = 0
  ==>
  begin
    assert entries_of(d) = 0 "destination dropped with entries in flight";
    free_destination_record(d);
  end;
end;

-- the other port reads and writes its own momentum in the shared beat, unaware of this port

rule "neighbour read"
  neighbour_phase = NEIGHBOUR_IDLE & !stream_ended & !aborted
==>
begin
  neighbour_phase := NEIGHBOUR_READING;
end;

rule "neighbour read response"
  neighbour_phase = NEIGHBOUR_READING
==>
begin
  assert neighbour_momentum = NONE "other port's momentum changed by this port";
  neighbour_phase := NEIGHBOUR_WRITING;
end;

rule "neighbour write response"
  neighbour_phase = NEIGHBOUR_WRITING
==>
begin
  cover write_count > 0 "other port's momentum written beside this port's write";
  neighbour_momentum := 0;
  neighbour_phase := NEIGHBOUR_DONE;
end;

-- software, or a read error under the abort rule

rule "abort"
  abortable & !aborted & taken > 0 & !port_idle()
==>
begin
  cover exists c: closing_t do c < closing_count & closing[c].momentum_waiting end
    "abort between the row write and the momentum write";
  aborted := true;
  pending := false;
end;

-- Every rule but this one moves the job forward, so a state with nothing enabled is a deadlock.
-- The next job starts from a clean memory, because jobs are independent here.
ruleset may_abort: boolean do
  rule "job done"
    (stream_ended | aborted) & !pending & port_idle()
    & neighbour_phase != NEIGHBOUR_READING & neighbour_phase != NEIGHBOUR_WRITING
  ==>
  begin
    for r: row_t do
      assert row_memory[r] = momentum_memory[r]
        "row and momentum hold different prefixes of their runs";
      if row_memory[r] != NONE then
        assert row_memory[r] < taken & stream[row_memory[r]].first = row_memory[r]
               & row_of(row_memory[r]) = r & run_fate[row_memory[r]] = STEPPED
          "row holds a run that was not stepped";
      end;
      if !aborted then
        assert row_memory[r] = stepped_last(r) "row lacks its last stepped run";
      end;
    end;
    for p: position_t do
      if p < taken & stream[p].first = p & run_fate[p] = STEPPED then
        assert exists q: position_t do q < taken & stream[q].first = p & fate[q] = APPLIED end
          "run stepped without a contributing position";
      end;
      if p < taken & !aborted then
        assert fate[p] != UNDECIDED "position never applied or dropped";
        if stream[p].first = p then
          assert run_fate[p] != RUN_UNDECIDED "run never decided";
        end;
      end;
    end;
    if neighbour_phase = NEIGHBOUR_DONE then
      assert neighbour_momentum = 0 "other port's momentum lost";
    else
      assert neighbour_momentum = NONE "other port's momentum changed by this port";
    end;
    cover !aborted & exists p: position_t do p < taken & fate[p] = DROPPED end
      "job completed with a dropped position";
    cover aborted & exists r: row_t do row_memory[r] != NONE end "aborted job left a written row";
    cover !aborted & exists p: position_t do exists q: position_t do
        p < q & q < taken & stream[p].first = p & stream[q].first = q & row_of(p) = row_of(q)
        & run_fate[p] = STEPPED & run_fate[q] = STEPPED
      end end
      "row stepped by two runs";

    for r: row_t do
      row_memory[r] := NONE;
      momentum_memory[r] := NONE;
    end;
    neighbour_momentum := NONE;
    neighbour_phase := NEIGHBOUR_IDLE;
    undefine stream;
    for p: position_t do
      fate[p] := UNDECIDED;
      run_fate[p] := RUN_UNDECIDED;
    end;
    taken := 0;
    stream_ended := false;
    abortable := may_abort;
    aborted := false;
  end;
end;

-- properties

invariant "entries in flight counted"
  forall d: destination_t do
    destinations[d].in_flight = entries_of(d)
  end;

invariant "a row is open or closing, never both"
  forall c: closing_t do
    c < closing_count -> open_destination(closing[c].row) = DESTINATIONS
  end;

invariant "closed destinations wait in close order"
  forall d: destination_t do
    destinations[d].state = CLOSED
    -> exists k: destination_t do k < close_count & closes[k] = d end
  end;
