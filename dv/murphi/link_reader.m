-- Link reader pipeline

const
  WINDOW : 3;
  AHEAD : 4;
  DEPTH : 2;
  STAGES : 4;
  CLASSIFY : 1;
  CALIBRATE : 2;
  WRITE : 4;
  HISTORY : 1;
  HITS_HELD : 9;

type
  Frame : -(HISTORY + 1) .. AHEAD - 1;
  Physical : 0 .. WINDOW - 1;

  Entry : record
    last : boolean;
    frame : Frame;
    use_shadow : boolean;
  end;

  Stage : record
    valid : boolean;
    entry : Entry;
  end;

  Slot : record
    hit : boolean;
    hit_frame : Frame;
    seen : boolean;
    last : boolean;
  end;

var
  phase : 0 .. 1;
  base : Physical;
  buffer_count : 0 .. DEPTH;
  buffer : array [0 .. DEPTH - 1] of Entry;
  pipe : array [1 .. STAGES] of Stage;
  staging : array [Physical] of Slot;

  -- calibration tables and commit
  table_version : boolean;
  active_version : boolean;
  commit_pending : boolean;
  commit_frame : Frame;

  -- frame checker sequence
  checker_frame : Frame;
  checker_closed : boolean;

  -- observers
  relocked : boolean;
  outstanding : 0 .. HITS_HELD;
  marked : array [1 .. HISTORY] of boolean;

function physical_of(frame : Frame) : Physical;
begin
  return (base + frame + WINDOW * (HISTORY + 1)) % WINDOW;
end;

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
  count := 0;
  for index := 0 to DEPTH - 1 do
    if index < buffer_count then
      count := count + 1;
    endif;
  endfor;
  for stage := 1 to STAGES do
    if pipe[stage].valid then
      count := count + 1;
    endif;
  endfor;
  for slot : Physical do
    if staging[slot].hit then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

procedure count_drop(entry : Entry; late : boolean);
begin
  outstanding := outstanding - 1;

  -- A late record belongs to a frame marked at its release, unless a relock
  -- let the frame be sent again.
  if late & !relocked & entry.frame >= -HISTORY then
    assert marked[-entry.frame] "late record in a frame released without a mark";
  endif;
end;

-- check the table copy that a stage reads
procedure check_table(stage : 1 .. STAGES);
var
  version : boolean;
begin
  if pipe[stage].valid then
    if pipe[stage].entry.frame >= 0 then
      if pipe[stage].entry.use_shadow then
        version := table_version;
      else
        version := active_version;
      endif;
      assert version = expected_version(pipe[stage].entry.frame)
        "record calibrated with the table of another frame";
    endif;
  endif;
end;

procedure release();
var
  slot : Physical;
  was_marked : boolean;
  age : 1 .. HISTORY;
begin
  slot := base;

  -- mark the frame and retire its hits
  was_marked := !staging[slot].seen | !staging[slot].last;
  if staging[slot].hit then
    assert staging[slot].hit_frame = 0 "hit released in another frame";
    outstanding := outstanding - 1;
  endif;
  age := HISTORY;
  while age > 1 do
    marked[age] := marked[age - 1];
    age := age - 1;
  end;
  marked[1] := was_marked;

  staging[slot].hit := false;
  undefine staging[slot].hit_frame;
  staging[slot].seen := false;
  staging[slot].last := false;
  base := (base + 1) % WINDOW;

  -- Copy the new table when the commit frame leaves. The shadow stays
  -- locked for one more frame, until every record that chose it has left
  -- the calibration stages.
  if commit_pending then
    if commit_frame = -1 then
      commit_pending := false;
      undefine commit_frame;
    else
      if commit_frame = 0 then
        active_version := table_version;
      endif;
      commit_frame := commit_frame - 1;
    endif;
  endif;

  -- age every frame held, saturating below the mark history
  for index := 0 to DEPTH - 1 do
    if index < buffer_count then
      if buffer[index].frame > -(HISTORY + 1) then
        buffer[index].frame := buffer[index].frame - 1;
      endif;
    endif;
  endfor;
  for stage := 1 to STAGES do
    if pipe[stage].valid then
      if pipe[stage].entry.frame > -(HISTORY + 1) then
        pipe[stage].entry.frame := pipe[stage].entry.frame - 1;
      endif;
    endif;
  endfor;
  for other : Physical do
    if staging[other].hit then
      if staging[other].hit_frame > -(HISTORY + 1) then
        staging[other].hit_frame := staging[other].hit_frame - 1;
      endif;
    endif;
  endfor;
  if !isundefined(checker_frame) then
    if checker_frame > -(HISTORY + 1) then
      checker_frame := checker_frame - 1;
    endif;
  endif;
end;

procedure write(entry : Entry);
var
  slot : Physical;
begin
  -- check the frame against the release again
  if entry.frame < 0 then
    count_drop(entry, true);
    return;
  endif;

  slot := physical_of(entry.frame);
  if staging[slot].hit then
    count_drop(entry, false);
  else
    staging[slot].hit := true;
    staging[slot].hit_frame := entry.frame;
  endif;
  staging[slot].seen := true;
  if entry.last then
    staging[slot].last := true;
  endif;
end;

procedure pop();
var
  entry : Entry;
begin
  pipe[1].valid := false;
  undefine pipe[1].entry;
  if buffer_count = 0 then
    return;
  endif;
  if buffer[0].frame >= WINDOW then
    return;
  endif;

  entry := buffer[0];
  for index := 0 to DEPTH - 2 do
    buffer[index] := buffer[index + 1];
  endfor;
  buffer_count := buffer_count - 1;
  undefine buffer[buffer_count];

  if entry.frame < 0 then
    count_drop(entry, true);
    return;
  endif;

  -- Choose the table by the frame of each record, so that a record of an
  -- earlier frame still in the pipeline, or read after a relock, keeps the
  -- old table.
  entry.use_shadow := commit_pending & commit_frame >= 0 & entry.frame >= commit_frame;

  pipe[1].valid := true;
  pipe[1].entry := entry;
end;

procedure cycle(push : boolean; last : boolean; frame : 0 .. AHEAD - 1; commit : boolean);
begin
  if phase = 0 then
    release();
  endif;

  -- stages that read the tables
  check_table(CLASSIFY);
  check_table(CALIBRATE);

  -- write, then move the pipeline on
  if pipe[WRITE].valid then
    write(pipe[WRITE].entry);
  endif;
  for stage := STAGES to 2 by -1 do
    pipe[stage] := pipe[stage - 1];
  endfor;
  pop();

  -- take a record from the frame checker
  if push & buffer_count < DEPTH then
    buffer[buffer_count].last := last;
    buffer[buffer_count].frame := frame;
    undefine buffer[buffer_count].use_shadow;
    buffer_count := buffer_count + 1;
    outstanding := outstanding + 1;
    checker_frame := frame;
    checker_closed := last;
  endif;

  if commit & !commit_pending then
    table_version := !table_version;
    commit_pending := true;
    commit_frame := WINDOW;
  endif;

  phase := 1 - phase;
end;

startstate "reset"
begin
  phase := 0;
  base := 0;
  buffer_count := 0;
  undefine buffer;
  for stage := 1 to STAGES do
    pipe[stage].valid := false;
    undefine pipe[stage].entry;
  endfor;
  for slot : Physical do
    staging[slot].hit := false;
    undefine staging[slot].hit_frame;
    staging[slot].seen := false;
    staging[slot].last := false;
  endfor;
  table_version := false;
  active_version := false;
  commit_pending := false;
  undefine commit_frame;
  undefine checker_frame;
  undefine checker_closed;
  relocked := false;
  outstanding := 0;

  -- frames before the first release need no mark
  for age := 1 to HISTORY do
    marked[age] := true;
  endfor;
end;

ruleset commit : boolean do
  rule "idle cycle"
    true
  ==>
  begin
    cycle(false, false, 0, commit);
  end;

  -- The frame checker passes records in sequence. Every record is a hit on
  -- one channel, since an empty record takes the path of a second hit.
  ruleset last : boolean; frame : 0 .. AHEAD - 1 do
    rule "cycle with a record"
      buffer_count < DEPTH
      & (isundefined(checker_frame)
         | frame > checker_frame
         | (frame = checker_frame & !checker_closed))
    ==>
    begin
      cycle(true, last, frame, commit);
    end;

    -- A sync record can relock the link to an earlier frame once.
    rule "cycle with a record after a relock"
      buffer_count < DEPTH & !relocked
    ==>
    begin
      relocked := true;
      cycle(true, last, frame, commit);
    end;
  endruleset;
endruleset;

invariant "every hit is held, released or counted"
  outstanding = hits_held();

invariant "staged hits belong to their slot"
  forall slot : Physical do
    staging[slot].hit
      -> staging[slot].hit_frame >= 0 & physical_of(staging[slot].hit_frame) = slot
  endforall;

invariant "one table outside a commit"
  commit_pending | active_version = table_version;

liveness "pipeline drains"
  buffer_count = 0 & forall stage : 1 .. STAGES do !pipe[stage].valid endforall;
