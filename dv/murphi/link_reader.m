-- Link checker, calibration and buffer pipeline

const
  EARLY : 1;
  DEPTH : 2;
  WRITE : 3;
  CALIBRATE_FIRST : 1;
  CALIBRATE_LAST : 2;
  LEAD : 4;
  AHEAD : 4;
  HISTORY : 1;
  JUMP : 1;
  HITS_HELD : 5;

  -- Rules of the checker, false shows the plan without them
  MARK_BROKEN : true;
  FLUSH_PIPELINE : true;
  DROP_REVISITS : true;

type
  Frame : -(HISTORY + 1) .. AHEAD - 1;
  Ahead : 0 .. AHEAD - 1;

  Entry : record
    frame : Frame;
    closes : boolean;
    use_new : boolean;
  end;

  Stage : record
    valid : boolean;
    entry : Entry;
  end;

var
  phase : 0 .. 1;
  pause : 0 .. JUMP;
  buffer_count : 0 .. DEPTH;
  buffer : array [0 .. DEPTH - 1] of Entry;
  pipe : array [1 .. WRITE] of Stage;

  -- completion and marks per frame from R on
  closed : array [Ahead] of boolean;
  overflow_mark : array [Ahead] of boolean;

  -- checker sequence
  checker_frame : Frame;
  checker_closed : boolean;
  broken : boolean;
  top : Frame;
  run_open : boolean;
  revisiting : boolean;

  -- calibration tables and commit
  table_version : boolean;
  active_version : boolean;
  commit_pending : boolean;
  commit_frame : -(HISTORY + 1) .. LEAD;
  realigned : boolean;

  -- observers
  relocked : boolean;
  outstanding : 0 .. HITS_HELD;
  lost : array [Ahead] of boolean;
  marked : array [1 .. HISTORY] of boolean;

function expected_version(frame : Frame) : boolean;
begin
  if commit_pending & frame < commit_frame then
    return !table_version;
  endif;
  return table_version;
end;

function hits_held() : 0 .. HITS_HELD;
var
  count : 0 .. HITS_HELD;
begin
  count := buffer_count;
  for stage := 1 to WRITE do
    if pipe[stage].valid then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

function pipe_count() : 0 .. WRITE;
var
  count : 0 .. WRITE;
begin
  count := 0;
  for stage := 1 to WRITE do
    if pipe[stage].valid then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

-- Releases that happen before a record checked now reaches the buffer
function releases_before_write() : 0 .. WRITE;
var
  count : 0 .. WRITE;
  held : 0 .. JUMP;
begin
  count := 0;
  held := pause;
  for k := 1 to WRITE do
    if (phase + k) % 2 = 0 then
      if held > 0 then
        held := held - 1;
      else
        count := count + 1;
      endif;
    endif;
  endfor;
  return count;
end;

-- A relock resends frames, so losses are followed only before it
procedure note_loss(frame : Frame);
begin
  if relocked then
    return;
  endif;
  if frame >= 0 then
    lost[frame] := true;
  elsif frame >= -HISTORY then
    assert marked[-frame] "record lost in a frame released without a mark";
  endif;
end;

procedure drop(frame : Frame; counts_as_loss : boolean);
begin
  outstanding := outstanding - 1;
  if counts_as_loss then
    note_loss(frame);
  endif;
end;

procedure check_table(stage : 1 .. WRITE);
var
  version : boolean;
begin
  if pipe[stage].valid & pipe[stage].entry.frame >= 0 then
    if pipe[stage].entry.use_new then
      version := table_version;
    else
      version := active_version;
    endif;
    assert version = expected_version(pipe[stage].entry.frame)
      "hit calibrated with the table of another frame";
  endif;
end;

procedure shift_frames(step : 1 .. JUMP + 1);
begin
  for index := 0 to DEPTH - 1 do
    if index < buffer_count then
      if buffer[index].frame - step >= -(HISTORY + 1) then
        buffer[index].frame := buffer[index].frame - step;
      else
        buffer[index].frame := -(HISTORY + 1);
      endif;
    endif;
  endfor;
  for stage := 1 to WRITE do
    if pipe[stage].valid then
      if pipe[stage].entry.frame - step >= -(HISTORY + 1) then
        pipe[stage].entry.frame := pipe[stage].entry.frame - step;
      else
        pipe[stage].entry.frame := -(HISTORY + 1);
      endif;
    endif;
  endfor;
  if !isundefined(checker_frame) then
    if checker_frame - step >= -(HISTORY + 1) then
      checker_frame := checker_frame - step;
    else
      checker_frame := -(HISTORY + 1);
    endif;
  endif;
  if !isundefined(top) then
    if top - step >= -(HISTORY + 1) then
      top := top - step;
    else
      top := -(HISTORY + 1);
    endif;
  endif;
  for frame : Ahead do
    if frame + step <= AHEAD - 1 then
      closed[frame] := closed[frame + step];
      overflow_mark[frame] := overflow_mark[frame + step];
      lost[frame] := lost[frame + step];
    else
      closed[frame] := false;
      overflow_mark[frame] := false;
      lost[frame] := false;
    endif;
  endfor;
end;

procedure advance_commit(step : 1 .. JUMP + 1);
begin
  if commit_pending then
    if commit_frame - step < 0 then
      active_version := table_version;
    endif;
    if commit_frame - step < -1 then
      commit_pending := false;
      undefine commit_frame;
    else
      commit_frame := commit_frame - step;
    endif;
  endif;
end;

-- Read frame 0 from the head and free its entries
procedure read_frame();
var
  was_marked : boolean;
  age : 1 .. HISTORY;
begin
  while buffer_count > 0 & buffer[0].frame = 0 do
    outstanding := outstanding - 1;
    for index := 0 to DEPTH - 2 do
      buffer[index] := buffer[index + 1];
    endfor;
    buffer_count := buffer_count - 1;
    undefine buffer[buffer_count];
  end;
  if buffer_count > 0 then
    assert buffer[0].frame > 0 "buffer head holds a frame before the released one";
  endif;

  was_marked := !closed[0] | overflow_mark[0];
  assert !lost[0] | was_marked "frame that lost a hit released complete and unmarked";
  age := HISTORY;
  while age > 1 do
    marked[age] := marked[age - 1];
    age := age - 1;
  end;
  marked[1] := was_marked;
end;

procedure flush();
begin
  for index := 0 to DEPTH - 1 do
    if index < buffer_count then
      drop(buffer[index].frame, true);
    endif;
  endfor;
  buffer_count := 0;
  undefine buffer;
  if FLUSH_PIPELINE then
    for stage := 1 to WRITE do
      if pipe[stage].valid then
        drop(pipe[stage].entry.frame, true);
        pipe[stage].valid := false;
        undefine pipe[stage].entry;
      endif;
    endfor;
  endif;
  for frame : Ahead do
    closed[frame] := false;
  endfor;
  if MARK_BROKEN then
    broken := true;
  endif;
end;

procedure release(realign : 0 .. 2);
begin
  if realign = 1 then
    -- lowered delay, frames 0 .. JUMP - 1 are never released
    flush();
    realigned := true;
    for frame := 0 to JUMP - 1 do
      lost[frame] := false;
    endfor;
    shift_frames(JUMP);
    advance_commit(JUMP);
  elsif realign = 2 then
    -- raised delay, releases pause
    flush();
    realigned := true;
    pause := JUMP;
  endif;

  if pause > 0 then
    pause := pause - 1;
    return;
  endif;
  read_frame();
  shift_frames(1);
  advance_commit(1);
end;

procedure write(entry : Entry);
begin
  assert entry.frame >= 0 "hit written at or after the release of its frame";
  assert entry.frame <= EARLY "hit written beyond the early limit";
  if buffer_count > 0 then
    assert buffer[buffer_count - 1].frame <= entry.frame "buffer out of frame order";
  endif;
  assert buffer_count < DEPTH "write to a full buffer";
  buffer[buffer_count] := entry;
  buffer_count := buffer_count + 1;
  if entry.closes & entry.frame >= 0 then
    closed[entry.frame] := true;
  endif;
end;

-- Classify an arriving hit against R as it will stand at the write
procedure check(frame : Frame; last : boolean);
var
  at_write : Frame;
  entry : Entry;
begin
  outstanding := outstanding + 1;
  if isundefined(checker_frame) | frame != checker_frame then
    broken := false;
  endif;

  if isundefined(checker_frame) | frame != checker_frame then
    run_open := false;
    revisiting := false;
  endif;
  checker_frame := frame;
  checker_closed := last;

  at_write := frame - releases_before_write();
  if at_write < 0 then
    drop(frame, true);
    broken := true;
    return;
  endif;
  if at_write > EARLY then
    drop(frame, true);
    broken := true;
    return;
  endif;

  -- A run of the frame in time revisits it when the last frame passed to the
  -- buffer is at or beyond it
  if !run_open then
    revisiting := !isundefined(top) & top >= frame;
    run_open := true;
  endif;
  if DROP_REVISITS & revisiting then
    -- the frame was sent before the relock, so the record repeats it
    drop(frame, false);
  elsif hits_held() >= DEPTH then
    drop(frame, true);
    broken := true;
    if frame >= 0 then
      overflow_mark[frame] := true;
    endif;
  else
    entry.frame := frame;
    entry.closes := last & (!MARK_BROKEN | !broken);
    entry.use_new := commit_pending & commit_frame >= 0 & frame >= commit_frame;
    pipe[1].valid := true;
    pipe[1].entry := entry;
    top := frame;
  endif;
end;

procedure cycle(push : boolean; last : boolean; frame : Frame; commit : boolean;
                realign : 0 .. 2);
begin
  if phase = 0 then
    release(realign);
  endif;

  check_table(CALIBRATE_FIRST);
  check_table(CALIBRATE_LAST);

  if pipe[WRITE].valid then
    write(pipe[WRITE].entry);
  endif;
  for stage := WRITE to 2 by -1 do
    pipe[stage] := pipe[stage - 1];
  endfor;
  pipe[1].valid := false;
  undefine pipe[1].entry;

  if push then
    check(frame, last);
  endif;

  if commit & !commit_pending then
    for stage := 1 to WRITE do
      if pipe[stage].valid then
        assert pipe[stage].entry.frame < LEAD "hit of frame C checked before its commit";
      endif;
    endfor;
    for index := 0 to DEPTH - 1 do
      if index < buffer_count then
        assert buffer[index].frame < LEAD "hit of frame C stored before its commit";
      endif;
    endfor;
    table_version := !table_version;
    commit_pending := true;
    commit_frame := LEAD;
  endif;

  phase := 1 - phase;
end;

startstate "reset"
begin
  phase := 0;
  pause := 0;
  buffer_count := 0;
  undefine buffer;
  for stage := 1 to WRITE do
    pipe[stage].valid := false;
    undefine pipe[stage].entry;
  endfor;
  for frame : Ahead do
    closed[frame] := false;
    overflow_mark[frame] := false;
    lost[frame] := false;
  endfor;
  undefine checker_frame;
  undefine checker_closed;
  broken := false;
  undefine top;
  run_open := false;
  revisiting := false;
  table_version := false;
  active_version := false;
  commit_pending := false;
  undefine commit_frame;
  realigned := false;
  relocked := false;
  outstanding := 0;
  for age := 1 to HISTORY do
    marked[age] := true;
  endfor;
end;

ruleset commit : boolean; realign : 0 .. 2 do
  rule "idle cycle"
    (realign = 0 | (phase = 0 & pause = 0 & !realigned))
  ==>
  begin
    cycle(false, false, 0, commit, realign);
  end;

  -- Hits in frame order on distinct channels, up to one frame beyond the limit
  ruleset last : boolean; frame : 0 .. AHEAD - 1 do
    rule "cycle with a hit"
      (realign = 0 | (phase = 0 & pause = 0 & !realigned))
      & (isundefined(checker_frame)
         | frame > checker_frame
         | (frame = checker_frame & !checker_closed))
    ==>
    begin
      cycle(true, last, frame, commit, realign);
    end;

    -- A sync record can relock the link to an earlier frame once
    rule "cycle with a hit after a relock"
      realign = 0 & !relocked & !isundefined(checker_frame) & frame <= checker_frame
    ==>
    begin
      relocked := true;
      checker_closed := false;
      run_open := false;
      revisiting := false;
      for held : Ahead do
        lost[held] := false;
      endfor;
      cycle(true, last, frame, commit, realign);
    end;
  endruleset;
endruleset;

invariant "every hit is held or dropped"
  outstanding = hits_held();

invariant "one table outside a commit"
  commit_pending | active_version = table_version;

invariant "buffer in frame order"
  forall index : 0 .. DEPTH - 2 do
    index + 1 < buffer_count -> buffer[index].frame <= buffer[index + 1].frame
  endforall;

liveness "buffer drains"
  buffer_count = 0 & forall stage : 1 .. WRITE do !pipe[stage].valid endforall;
