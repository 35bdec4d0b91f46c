-- a value is the number of runs a row holds. Every position carries its run's ordinal among the
-- runs of its row and its index in the run, so a step applied twice, out of order, to another
-- run or to another row's words fails where it is applied

const
  DESTINATIONS: 2;
  CLOSINGS: 2;
  POSITIONS: 6;

type
  row_t: scalarset(3);
  destination_t: 0..DESTINATIONS-1;
  closing_t: 0..CLOSINGS-1;
  closing_count_t: 0..CLOSINGS;
  version_t: 0..POSITIONS;
  depth_t: 0..POSITIONS;
  kind_t: enum { OPEN, JOIN };
  destination_state_t: enum { FREE, OPENED, CLOSED };

  compare_stage_t: record
    valid: boolean;
    marker: boolean;
    row: row_t;
    first: boolean;
    last: boolean;
    run: version_t;
    index: version_t;
  end;

  action_stage_t: record
    valid: boolean;
    marker: boolean;
    row: row_t;
    first: boolean;
    last: boolean;
    run: version_t;
    index: version_t;
    hit: boolean;
    destination: destination_t;
    closing_hit: boolean;
    closing: closing_t;
    same: boolean;
  end;

  destination_rec_t: record
    state: destination_state_t;
    row: row_t;
    run: version_t;
    count: depth_t;
    base: version_t;
    joined: version_t;
  end;

  closing_rec_t: record
    valid: boolean;
    accepted: boolean;
    row: row_t;
    run: version_t;
    length: version_t;
    destination: destination_t;
  end;

  -- a position issued to the reorder buffer, completed by the datapath in issue order
  step_t: record
    kind: kind_t;
    destination: destination_t;
    row: row_t;
    run: version_t;
    index: version_t;
    read: version_t;
  end;

var
  sent: depth_t;
  ended: boolean;
  abortable: boolean;
  aborted: boolean;
  done: boolean;
  in_run: boolean;
  run_row: row_t;
  run_length: version_t;
  runs_of: array [row_t] of version_t;
  memory: array [row_t] of version_t;

  compare: compare_stage_t;
  action: action_stage_t;
  last_destination: destination_t;
  last_closing: closing_t;

  destinations: array [destination_t] of destination_rec_t;
  closings: array [closing_t] of closing_rec_t;
  closes: array [closing_t] of closing_t;
  close_count: closing_count_t;

  steps: array [depth_t] of step_t;
  in_flight: depth_t;

-- helpers

function closing_holds(r: row_t): boolean;
begin
  return exists c: closing_t do closings[c].valid & closings[c].row = r end;
end;

function open_holds(r: row_t): boolean;
begin
  return exists d: destination_t do destinations[d].state = OPENED & destinations[d].row = r end;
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

function free_destination(): 0..DESTINATIONS;
begin
  for d: destination_t do
    if destinations[d].state = FREE then
      return d;
    end;
  end;
  return DESTINATIONS;
end;

function free_closing(): closing_count_t;
begin
  for c: closing_t do
    if !closings[c].valid then
      return c;
    end;
  end;
  return CLOSINGS;
end;

procedure issue(k: kind_t; d: destination_t; r: row_t; run: version_t; index: version_t);
begin
  assert in_flight < POSITIONS "more steps in flight than positions";
  if k = OPEN then
    assert !closing_holds(r) "row read while it is closing";
  end;
  steps[in_flight].kind := k;
  steps[in_flight].destination := d;
  steps[in_flight].row := r;
  steps[in_flight].run := run;
  steps[in_flight].index := index;
  if k = OPEN then
    steps[in_flight].read := memory[r];
  end;
  in_flight := in_flight + 1;
  destinations[d].count := destinations[d].count + 1;
  last_destination := d;
end;

-- the run's last position closes its destination, whose words stay until the drain
procedure close(d: destination_t; c: closing_t; length: version_t);
begin
  closings[c].valid := true;
  closings[c].accepted := false;
  closings[c].row := destinations[d].row;
  closings[c].run := destinations[d].run;
  closings[c].length := length;
  closings[c].destination := d;
  closes[close_count] := c;
  close_count := close_count + 1;
  destinations[d].state := CLOSED;
  last_closing := c;
end;

procedure free_destination_record(d: destination_t);
begin
  undefine destinations[d];
  destinations[d].state := FREE;
  destinations[d].count := 0;
end;

procedure pop_close();
begin
  for k: closing_t do
    if k + 1 < close_count then
      closes[k] := closes[k + 1];
    end;
  end;
  undefine closes[close_count - 1];
  close_count := close_count - 1;
end;

-- one clock edge, with a position (or the end of stream) entering the compare stage

procedure clock(has_input: boolean; marker: boolean; r: row_t; last: boolean);
var
  target: destination_t;
  waits: boolean;
  leave: boolean;
  f: 0..DESTINATIONS;
  c: closing_count_t;
  captured: action_stage_t;
begin
  -- compare stage, against the state before this edge and the position in the action stage
  undefine captured;
  captured.valid := compare.valid;
  if compare.valid then
    captured.marker := compare.marker;
    if !compare.marker then
      captured.row := compare.row;
      captured.first := compare.first;
      captured.last := compare.last;
      captured.run := compare.run;
      captured.index := compare.index;
      captured.hit := false;
      captured.closing_hit := false;
      captured.same := false;
      if action.valid then
        if !action.marker then
          captured.same := action.row = compare.row;
        end;
      end;
      for d: destination_t do
        if destinations[d].state = OPENED & destinations[d].row = compare.row then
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
      cover compare.first & captured.closing_hit & !captured.same
        "new run compared against an older close";
    end;
  end;

  -- action stage
  leave := false;
  if action.valid then
    if aborted then
      if action.marker then
        for d: destination_t do
          if destinations[d].state = OPENED then
            destinations[d].state := FREE;
            undefine destinations[d].row;
            undefine destinations[d].run;
            undefine destinations[d].base;
            undefine destinations[d].joined;
          end;
        end;
        if close_count = 0 & !exists k: closing_t do closings[k].valid end & in_flight = 0 then
          for row: row_t do
            assert memory[row] <= runs_of[row] "row holds a run never sent";
          end;
          done := true;
          leave := true;
        end;
      else
        leave := true;
      end;
    elsif action.marker then
      if !exists d: destination_t do destinations[d].state != FREE end
         & !exists k: closing_t do closings[k].valid end & in_flight = 0 then
        for row: row_t do
          assert memory[row] = runs_of[row] "row does not hold every run once";
        end;
        done := true;
        leave := true;
      end;
    else
      -- A run's first position never joins. The position ahead, when it holds the same row,
      -- closed that row's last run in the cycle this position was compared, so the forward
      -- names the closing entry it took.
      if action.first then
        assert !action.hit | action.same "run starts while an older run of its row is open";
        if action.hit then
          action.hit := false;
          undefine action.destination;
        end;
        if action.same then
          cover !action.closing_hit "new run waits on the close made in its compare cycle";
          action.closing_hit := true;
          action.closing := last_closing;
          action.same := false;
        end;
        waits := action.closing_hit;
        if waits then
          waits := closings[action.closing].valid;
          cover !waits "wait ended by the written pulse";
        end;
        if action.closing_hit & !waits then
          action.closing_hit := false;
          undefine action.closing;
        end;
        if !waits then
          f := free_destination();
          c := free_closing();
          cover f = DESTINATIONS "run waits for a free destination";
          cover f != DESTINATIONS & action.last & c = CLOSINGS
            "run of one position waits for a closing entry";
          if f != DESTINATIONS & (!action.last | c != CLOSINGS) then
            undefine destinations[f];
            destinations[f].state := OPENED;
            destinations[f].row := action.row;
            destinations[f].run := action.run;
            destinations[f].count := 0;
            destinations[f].joined := 0;
            issue(OPEN, f, action.row, action.run, action.index);
            if action.last then
              close(f, c, action.index);
            end;
            leave := true;
          end;
        end;
      else
        if action.same then
          target := last_destination;
          cover !action.hit "position joined its run through the forward";
        else
          assert action.hit "position of a run that is not open";
          target := action.destination;
        end;
        c := free_closing();
        cover action.last & c = CLOSINGS "last position waits for a closing entry";
        if !action.last | c != CLOSINGS then
          assert destinations[target].state = OPENED & destinations[target].row = action.row
                 & destinations[target].run = action.run
                 "join of a destination that holds another run";
          issue(JOIN, target, action.row, action.run, action.index);
          if action.last then
            cover destinations[target].count > 1 "run closed with steps in flight";
            close(target, c, action.index);
          end;
          leave := true;
        end;
      end;
    end;
  end;

  -- the compare stage moves on when the action stage is empty or its position leaves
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
      compare.row := r;
      compare.first := !in_run;
      compare.last := last;
      if !in_run then
        runs_of[r] := runs_of[r] + 1;
        run_length := 0;
      end;
      run_length := run_length + 1;
      compare.run := runs_of[r];
      compare.index := run_length;
      in_run := !last;
      if last then
        undefine run_row;
        undefine run_length;
      else
        run_row := r;
      end;
    end;
  end;
end;

procedure start_job(may_abort: boolean);
begin
  abortable := may_abort;
  sent := 0;
  ended := false;
  aborted := false;
  done := false;
  in_run := false;
  undefine run_row;
  undefine run_length;
  for r: row_t do
    runs_of[r] := 0;
    memory[r] := 0;
  end;
  undefine compare;
  compare.valid := false;
  undefine action;
  action.valid := false;
  undefine last_destination;
  undefine last_closing;
  undefine destinations;
  for d: destination_t do
    destinations[d].state := FREE;
    destinations[d].count := 0;
  end;
  undefine closings;
  for c: closing_t do
    closings[c].valid := false;
  end;
  undefine closes;
  close_count := 0;
  undefine steps;
  in_flight := 0;
end;

-- Software may abort only a job chosen as abortable at its start, so that the liveness property
-- is checked on jobs that no abort rescues.

ruleset may_abort: boolean do
  startstate
  begin
    start_job(may_abort);
  end;

  -- once the port is done, the next job starts from an idle table
  rule "next job"
    done
  ==>
  begin
    start_job(may_abort);
  end;
end;

-- clock edges, with the source offering nothing, a position or the end of stream. A run is sent
-- whole, and its last position is marked.

rule "cycle"
  !done
==>
var
  r: row_t;
begin
  undefine r;
  clock(false, false, r, false);
end;

ruleset r: row_t; last: boolean do
  rule "cycle with a position"
    !done & !ended & sent < POSITIONS
    & (last | sent + 1 < POSITIONS)
    & (!in_run | run_row = r)
  ==>
  begin
    clock(true, false, r, last);
  end;
end;

rule "cycle with the end of stream"
  !done & !ended & sent > 0 & !in_run
==>
var
  r: row_t;
begin
  undefine r;
  clock(true, true, r, false);
end;

-- the datapath applies the oldest step and pulses its destination

rule "step done"
  in_flight > 0
==>
var
  s: step_t;
  d: destination_t;
begin
  s := steps[0];
  d := s.destination;
  if !aborted then
    assert destinations[d].state != FREE & destinations[d].row = s.row & destinations[d].run = s.run
           "step on words that belong to another run";
    if s.kind = OPEN then
      assert memory[s.row] = s.read "row changed under its opening read";
      assert s.read + 1 = s.run "run opened on a row that lacks an older run or holds a later one";
      destinations[d].base := s.read;
    end;
    assert destinations[d].joined + 1 = s.index "step applied out of order or twice";
    destinations[d].joined := s.index;
  end;
  destinations[d].count := destinations[d].count - 1;
  for i: depth_t do
    if i + 1 < POSITIONS then
      steps[i] := steps[i + 1];
    end;
  end;
  undefine steps[POSITIONS - 1];
  in_flight := in_flight - 1;
end;

-- the optimizer takes closed runs in close order once their last step is done, and the drain
-- frees the destination

rule "close accepted"
  close_count > 0 & destinations[closings[closes[0]].destination].count = 0
==>
var
  c: closing_t;
  d: destination_t;
begin
  c := closes[0];
  d := closings[c].destination;
  assert closings[c].valid & !closings[c].accepted & destinations[d].state = CLOSED
         "close taken for an entry that is not closed";
  assert steps_of(d) = 0 "close taken with steps of its destination in flight";
  if aborted then
    undefine closings[c];
    closings[c].valid := false;
  else
    assert destinations[d].joined = closings[c].length "run closed without all of its positions";
    assert destinations[d].base + 1 = closings[c].run "run stepped on the wrong row value";
    closings[c].accepted := true;
    undefine closings[c].destination;
  end;
  pop_close();
  free_destination_record(d);
end;

-- the last write response of a run, row and momentum, in any order among runs

ruleset c: closing_t do
  rule "row written"
    closings[c].valid & closings[c].accepted
  ==>
  begin
    assert closings[c].run = memory[closings[c].row] + 1 "run written twice or out of order";
    memory[closings[c].row] := closings[c].run;
    undefine closings[c];
    closings[c].valid := false;
  end;

  -- the writer drops a closed run of an aborted job whose first burst has not been issued
  rule "row dropped"
    aborted & closings[c].valid & closings[c].accepted
  ==>
  begin
    undefine closings[c];
    closings[c].valid := false;
  end;
end;

rule "abort"
  abortable & !aborted & !done
==>
begin
  aborted := true;
end;

-- properties

invariant "a row in at most one entry"
  forall r: row_t do
    !(open_holds(r) & closing_holds(r))
    & forall d: destination_t do
        forall j: destination_t do
          (d != j & destinations[d].state = OPENED & destinations[j].state = OPENED)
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
    destinations[d].count = steps_of(d)
  end;

invariant "closed destinations wait in close order"
  forall d: destination_t do
    destinations[d].state = CLOSED
    -> exists k: closing_t do
         k < close_count & closings[closes[k]].valid & closings[closes[k]].destination = d
       end
  end;

liveness "port done"
  done;
