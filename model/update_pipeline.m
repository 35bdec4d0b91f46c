-- a value is the number of updates a row holds, and every occurrence carries its ordinal among
-- the occurrences of its row, so an update applied twice, out of order or to another row's words
-- fails where it is applied

const
  DESTINATIONS: 2;
  CLOSINGS: 2;
  OCCURRENCES: 6;

type
  row_t: scalarset(5);
  destination_t: 0..DESTINATIONS-1;
  closing_t: 0..CLOSINGS-1;
  version_t: 0..OCCURRENCES;
  depth_t: 0..OCCURRENCES;
  kind_t: enum { OPEN, JOIN };

  compare_stage_t: record
    valid: boolean;
    marker: boolean;
    row: row_t;
    ordinal: version_t;
    position: depth_t;
  end;

  action_stage_t: record
    valid: boolean;
    marker: boolean;
    row: row_t;
    ordinal: version_t;
    position: depth_t;
    hit: boolean;
    destination: destination_t;
    closing_hit: boolean;
    closing: closing_t;
    same: boolean;
  end;

  destination_rec_t: record
    valid: boolean;
    row: row_t;
    count: depth_t;
    value: version_t;
  end;

  closing_rec_t: record
    valid: boolean;
    accepted: boolean;
    row: row_t;
    destination: destination_t;
    value: version_t;
    cause: depth_t;
  end;

  -- an occurrence issued to the reorder buffer, completed by the datapath in issue order
  step_t: record
    kind: kind_t;
    destination: destination_t;
    row: row_t;
    ordinal: version_t;
    read: version_t;
  end;

var
  sent: depth_t;
  ended: boolean;
  aborted: boolean;
  done: boolean;
  occurrences_of: array [row_t] of version_t;
  memory: array [row_t] of version_t;

  compare: compare_stage_t;
  action: action_stage_t;
  last_destination: destination_t;

  destinations: array [destination_t] of destination_rec_t;
  older: array [destination_t] of array [destination_t] of boolean;
  closings: array [closing_t] of closing_rec_t;
  close_valid: boolean;
  close_entry: closing_t;

  steps: array [depth_t] of step_t;
  in_flight: depth_t;

-- helpers

function closing_holds(r: row_t): boolean;
begin
  return exists c: closing_t do closings[c].valid & closings[c].row = r end;
end;

function destination_holds(r: row_t): boolean;
begin
  return exists d: destination_t do destinations[d].valid & destinations[d].row = r end;
end;

function steps_of(d: destination_t): depth_t;
var
  n: depth_t;
begin
  n := 0;
  for i: depth_t do
    if i < in_flight then
      if steps[i].destination = d then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

-- the destination becomes the most recently joined
procedure touch(d: destination_t);
begin
  for j: destination_t do
    if j != d then
      older[j][d] := true;
      older[d][j] := false;
    end;
  end;
end;

function idle_destination(d: destination_t): boolean;
begin
  return destinations[d].valid & destinations[d].count = 0;
end;

-- the least recently joined idle destination, DESTINATIONS if none
function victim(): 0..DESTINATIONS;
var
  oldest: boolean;
begin
  for d: destination_t do
    if idle_destination(d) then
      oldest := true;
      for j: destination_t do
        if j != d & idle_destination(j) & !older[d][j] then
          oldest := false;
        end;
      end;
      if oldest then
        return d;
      end;
    end;
  end;
  return DESTINATIONS;
end;

function free_destination(): 0..DESTINATIONS;
begin
  for d: destination_t do
    if !destinations[d].valid then
      return d;
    end;
  end;
  return DESTINATIONS;
end;

function free_closing(): 0..CLOSINGS;
begin
  for c: closing_t do
    if !closings[c].valid then
      return c;
    end;
  end;
  return CLOSINGS;
end;

function lowest_idle(): 0..DESTINATIONS;
begin
  for d: destination_t do
    if idle_destination(d) then
      return d;
    end;
  end;
  return DESTINATIONS;
end;

procedure issue(k: kind_t; d: destination_t; r: row_t; ordinal: version_t);
begin
  assert in_flight < OCCURRENCES "more steps in flight than occurrences";
  if k = OPEN then
    assert !closing_holds(r) "row read while it is closing";
  end;
  steps[in_flight].kind := k;
  steps[in_flight].destination := d;
  steps[in_flight].row := r;
  steps[in_flight].ordinal := ordinal;
  if k = OPEN then
    steps[in_flight].read := memory[r];
  end;
  in_flight := in_flight + 1;
  destinations[d].count := destinations[d].count + 1;
  touch(d);
  last_destination := d;
end;

-- the destination's row moves to a closing entry, and its words stay until the close is taken
procedure close(d: destination_t; c: closing_t; cause: depth_t);
begin
  assert destinations[d].count = 0 "close with steps in flight";
  assert !close_valid "second close while one waits";
  closings[c].valid := true;
  closings[c].accepted := false;
  closings[c].row := destinations[d].row;
  closings[c].destination := d;
  closings[c].cause := cause;
  close_valid := true;
  close_entry := c;
  destinations[d].valid := false;
  undefine destinations[d].row;
end;

-- one clock edge, with an occurrence (or the end of stream) entering the compare stage

procedure clock(has_input: boolean; marker: boolean; r: row_t);
var
  join: boolean;
  target: destination_t;
  waits: boolean;
  leave: boolean;
  f: 0..DESTINATIONS;
  v: 0..DESTINATIONS;
  c: 0..CLOSINGS;
  captured: action_stage_t;
begin
  -- compare stage, against the state before this edge and the row in the action stage
  undefine captured;
  captured.valid := compare.valid;
  if compare.valid then
    captured.marker := compare.marker;
    if !compare.marker then
      captured.row := compare.row;
      captured.ordinal := compare.ordinal;
      captured.position := compare.position;
      captured.hit := false;
      captured.closing_hit := false;
      captured.same := false;
      if action.valid then
        if !action.marker then
          captured.same := action.row = compare.row;
        end;
      end;
      for d: destination_t do
        if destinations[d].valid & destinations[d].row = compare.row then
          captured.hit := true;
          captured.destination := d;
        end;
      end;
      for k: closing_t do
        if closings[k].valid & closings[k].row = compare.row then
          captured.closing_hit := true;
          captured.closing := k;
        end;
      end;
    end;
  end;

  -- action stage
  leave := false;
  if action.valid & !close_valid then
    if action.marker & aborted then
      for d: destination_t do
        if destinations[d].valid then
          destinations[d].valid := false;
          undefine destinations[d].row;
          undefine destinations[d].value;
        end;
      end;
      if !exists k: closing_t do closings[k].valid end & in_flight = 0 then
        for row: row_t do
          assert memory[row] <= occurrences_of[row] "row holds an update never sent";
        end;
        done := true;
        leave := true;
      end;
    elsif aborted then
      leave := true;
    elsif action.marker then
      v := lowest_idle();
      c := free_closing();
      cover v != DESTINATIONS & c = CLOSINGS "end of stream waits for a closing entry";
      if v != DESTINATIONS & c != CLOSINGS then
        close(v, c, 0);
      elsif !exists d: destination_t do destinations[d].valid end
            & !exists k: closing_t do closings[k].valid end & in_flight = 0 then
        for row: row_t do
          assert memory[row] = occurrences_of[row] "row does not hold every update once";
        end;
        done := true;
        leave := true;
      end;
    else
      join := action.same | action.hit;
      if action.same then
        target := last_destination;
        cover !action.hit "row just opened joined through the forward";
      elsif action.hit then
        target := action.destination;
      end;
      waits := !join & action.closing_hit;
      if waits then
        waits := closings[action.closing].valid;
        cover !waits "wait ended by the written pulse";
      end;

      -- a closing entry seen free is forgotten, because this occurrence may take it next
      if action.closing_hit & !waits then
        action.closing_hit := false;
        undefine action.closing;
      end;
      if waits then
        if closings[action.closing].cause != 0 then
          cover action.position = closings[action.closing].cause + 1
                "row recurs right after it was chosen for closing";
          cover action.position = closings[action.closing].cause + 2
                "row recurs two occurrences after it was chosen for closing";
          cover action.position = closings[action.closing].cause + 3
                "row recurs three occurrences after it was chosen for closing";
        end;
      end;
      if join then
        assert destinations[target].valid & destinations[target].row = action.row
               "join of a destination that holds another row";
        issue(JOIN, target, action.row, action.ordinal);
        leave := true;
      elsif !waits then
        f := free_destination();
        v := victim();
        c := free_closing();
        if f != DESTINATIONS then
          destinations[f].valid := true;
          destinations[f].row := action.row;
          destinations[f].count := 0;
          issue(OPEN, f, action.row, action.ordinal);
          leave := true;
        elsif v != DESTINATIONS & c != CLOSINGS then
          close(v, c, action.position);
        else
          cover v = DESTINATIONS "open waits for an idle destination";
          cover v != DESTINATIONS "open waits for a closing entry";
        end;
      end;
    end;
  end;

  -- the compare stage moves on when the action stage is empty or its occurrence leaves
  if !action.valid | leave then
    action := captured;
    undefine compare;
    compare.valid := false;
  end;

  if !compare.valid & has_input then
    compare.valid := true;
    compare.marker := marker;
    if marker then
      ended := true;
    else
      sent := sent + 1;
      occurrences_of[r] := occurrences_of[r] + 1;
      compare.row := r;
      compare.ordinal := occurrences_of[r];
      compare.position := sent;
    end;
  end;
end;

procedure start_job();
begin
  sent := 0;
  ended := false;
  aborted := false;
  done := false;
  for r: row_t do
    occurrences_of[r] := 0;
    memory[r] := 0;
  end;
  undefine compare;
  compare.valid := false;
  undefine action;
  action.valid := false;
  undefine last_destination;
  undefine destinations;
  for d: destination_t do
    destinations[d].valid := false;
    destinations[d].count := 0;
    for j: destination_t do
      older[d][j] := d < j;
    end;
  end;
  undefine closings;
  for c: closing_t do
    closings[c].valid := false;
  end;
  close_valid := false;
  undefine close_entry;
  undefine steps;
  in_flight := 0;
end;

startstate
begin
  start_job();
end;

-- once the port is done, the next job starts from an idle table
rule "next job"
  done
==>
begin
  start_job();
end;

-- clock edges, with the source offering nothing, an occurrence or the end of stream

rule "cycle"
  !done
==>
var
  r: row_t;
begin
  undefine r;
  clock(false, false, r);
end;

ruleset r: row_t do
  rule "cycle with an occurrence"
    !done & !ended & sent < OCCURRENCES
  ==>
  begin
    clock(true, false, r);
  end;
end;

rule "cycle with the end of stream"
  !done & !ended & sent > 0
==>
var
  r: row_t;
begin
  undefine r;
  clock(true, true, r);
end;

-- the datapath applies the oldest occurrence and pulses its destination

rule "occurrence done"
  in_flight > 0
==>
var
  s: step_t;
  base: version_t;
begin
  s := steps[0];
  if aborted then
    -- the datapath discards the steps of an aborted job, and every occurrence still pulses
  elsif s.kind = OPEN then
    assert memory[s.row] = s.read & !closing_holds(s.row) "row changed under its opening read";
    base := s.read;
  else
    assert destinations[s.destination].valid & destinations[s.destination].row = s.row
           "update of words that belong to another row";
    base := destinations[s.destination].value;
  end;
  if !aborted then
    assert base + 1 = s.ordinal "update applied out of order or twice";
    destinations[s.destination].value := s.ordinal;
  end;
  destinations[s.destination].count := destinations[s.destination].count - 1;
  for i: depth_t do
    if i + 1 < OCCURRENCES then
      steps[i] := steps[i + 1];
    end;
  end;
  undefine steps[OCCURRENCES - 1];
  in_flight := in_flight - 1;
end;

-- the datapath takes the close request, and its drain reads the destination's words

rule "close accepted"
  close_valid
==>
var
  d: destination_t;
begin
  d := closings[close_entry].destination;
  assert steps_of(d) = 0 "close taken with steps of its destination in flight";
  closings[close_entry].accepted := true;
  closings[close_entry].value := destinations[d].value;
  undefine closings[close_entry].destination;
  if !destinations[d].valid then
    undefine destinations[d].value;
  end;
  close_valid := false;
  undefine close_entry;
end;

-- the last write response of a closed row, in any order

ruleset c: closing_t do
  rule "row written"
    closings[c].valid & closings[c].accepted
  ==>
  begin
    assert closings[c].value >= memory[closings[c].row] "write of an older value";
    memory[closings[c].row] := closings[c].value;
    undefine closings[c];
    closings[c].valid := false;
  end;

  -- the writer drops a closed row of an aborted job whose first burst has not been issued
  rule "row dropped"
    aborted & closings[c].valid & closings[c].accepted
  ==>
  begin
    undefine closings[c];
    closings[c].valid := false;
  end;
end;

rule "abort"
  !aborted & !done
==>
begin
  aborted := true;
end;

-- properties

invariant "a row in at most one entry"
  forall r: row_t do
    !(destination_holds(r) & closing_holds(r))
    & forall d: destination_t do
        forall j: destination_t do
          (d != j & destinations[d].valid & destinations[j].valid)
          -> destinations[d].row != destinations[j].row
        end
      end
    & forall c: closing_t do
        forall k: closing_t do
          (c != k & closings[c].valid & closings[k].valid) -> closings[c].row != closings[k].row
        end
      end
  end;

invariant "counts match the steps in flight"
  forall d: destination_t do
    destinations[d].valid -> destinations[d].count = steps_of(d)
  end;

invariant "steps only on open destinations"
  forall d: destination_t do
    !destinations[d].valid -> (destinations[d].count = steps_of(d) & (aborted | steps_of(d) = 0))
  end;

invariant "one close waits at a time"
  close_valid -> (closings[close_entry].valid & !closings[close_entry].accepted);

liveness "port done"
  done;
