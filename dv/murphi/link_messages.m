-- Link messages and frame checker

const
  LINKS : 1;
  CHANNELS : 1;
  MODULUS : 8;
  HALF : 4;
  EARLY : 2;
  DEPTH : 2;
  LEAD : 4;
  LAG : 5;
  HISTORY : 2;
  FAR : 8;
  HITS_HELD : 3;

type
  Link : scalarset(LINKS);
  Channel : 0 .. CHANNELS - 1;
  Frame : -FAR .. LEAD + 1;
  Extended : -FAR - HALF .. LEAD + HALF;
  Step : -HALF .. HALF - 1;
  Ahead : 0 .. HALF - 1;
  Kind : enum { HIT, EMPTY, SYNC, RESERVED };
  Reason : enum { LATE, UNLOCKED, DUPLICATE, PROTOCOL, OVERFLOW };

  Entry : record
    channel : Channel;
    frame : Frame;
    truth : Frame;
  end;

  FrontEnd : record
    frame : -LAG .. LEAD + 1;
    open : boolean;
    restarted : boolean;
  end;

  Checker : record
    locked : boolean;
    current : Frame;
    closed : boolean;
    seen_frame : Frame;
    seen : array [Channel] of boolean;
    restart : boolean;
    revisited : boolean;
    stored_any : boolean;
    last_stored : Frame;
  end;

  State : record
    in_time : boolean;
    closed : boolean;
    marked : boolean;
  end;

  Buffer : record
    count : 0 .. DEPTH;
    entry : array [0 .. DEPTH - 1] of Entry;
  end;

var
  synced : boolean;
  front_end : array [Link] of FrontEnd;
  checker : array [Link] of Checker;
  buffer : array [Link] of Buffer;
  state : array [Link] of array [Ahead] of State;

  -- observers
  outstanding : array [Link] of 0 .. HITS_HELD + 1;
  marked : array [Link] of array [1 .. HISTORY] of boolean;
  lost : array [Link] of array [Ahead] of boolean;

function step_of(truth : Frame; current : Frame) : Step;
var
  difference : 0 .. MODULUS - 1;
begin
  difference := ((truth - current) % MODULUS + MODULUS) % MODULUS;
  if difference >= HALF then
    return difference - MODULUS;
  endif;
  return difference;
end;

procedure unlock(link : Link);
begin
  checker[link].locked := false;
  undefine checker[link].current;
  undefine checker[link].closed;
end;

procedure drop(link : Link; kind : Kind; frame : Extended; truth : Frame; reason : Reason);
begin
  if kind = HIT then
    outstanding[link] := outstanding[link] - 1;
  endif;

  -- A late record belongs to a frame marked at its release. A frame sent again
  -- after a restart can be late although it was complete.
  if reason = LATE & !front_end[link].restarted & frame = truth & truth < 0
     & truth >= -HISTORY then
    assert marked[link][-truth] "late record in a frame released without a mark";
  endif;

  -- Early and overflow drops lose a hit of a frame still to be released
  if kind = HIT & !front_end[link].restarted & (reason = OVERFLOW | reason = PROTOCOL)
     & frame = truth & truth >= 0 & truth < HALF then
    lost[link][truth] := true;
  endif;
end;

procedure arrive(link : Link; kind : Kind; channel : Channel; last : boolean; truth : Frame);
var
  step : Step;
  extended : Extended;
  frame : Ahead;
begin
  if kind = HIT then
    outstanding[link] := outstanding[link] + 1;
  endif;

  -- check 1, everything until the block has its frame sync
  if !synced then
    drop(link, kind, truth, truth, UNLOCKED);
    return;
  endif;

  -- check 2, lock or relock on a sync record
  if kind = SYNC then
    if checker[link].locked & checker[link].current + 1 != truth then
      drop(link, kind, truth, truth, PROTOCOL);
    endif;
    if !checker[link].locked | checker[link].current + 1 != truth then
      checker[link].restart := true;
    endif;
    checker[link].locked := true;
    checker[link].current := truth - 1;
    checker[link].closed := true;
    return;
  endif;
  if !checker[link].locked then
    drop(link, kind, truth, truth, UNLOCKED);
    return;
  endif;

  -- checks 3 to 7 on the extended frame
  step := step_of(truth, checker[link].current);
  extended := checker[link].current + step;
  if step < 0 | (step = 0 & checker[link].closed) then
    drop(link, kind, extended, truth, DUPLICATE);
    return;
  endif;
  if extended >= HALF then
    drop(link, kind, extended, truth, PROTOCOL);
    return;
  endif;
  checker[link].current := extended;
  checker[link].closed := last;
  if extended < -HALF then
    drop(link, kind, extended, truth, LATE);
    unlock(link);
    return;
  endif;
  if extended < 0 then
    drop(link, kind, extended, truth, LATE);
    return;
  endif;
  assert extended = truth "record taken with a wrong frame";
  frame := extended;
  if extended > EARLY then
    state[link][frame].marked := true;
    drop(link, kind, extended, truth, PROTOCOL);
    return;
  endif;

  -- check 8 onwards, the record arrived in time. A run of the frame opens at a
  -- change of frame or after a lock, and revisits the frame when the last frame
  -- stored is at or beyond it.
  state[link][frame].in_time := true;
  if last then
    state[link][frame].closed := true;
  endif;
  if isundefined(checker[link].seen_frame) | checker[link].seen_frame != frame then
    checker[link].seen_frame := frame;
    for other : Channel do
      checker[link].seen[other] := false;
    endfor;
    checker[link].restart := true;
  endif;
  if checker[link].restart then
    checker[link].revisited := checker[link].stored_any & checker[link].last_stored >= frame;
    checker[link].restart := false;
  endif;
  if kind = RESERVED | (kind = EMPTY & !last) then
    drop(link, kind, extended, truth, PROTOCOL);
    return;
  endif;
  if kind = EMPTY then
    return;
  endif;
  if checker[link].seen[channel] then
    drop(link, kind, extended, truth, DUPLICATE);
    return;
  endif;
  if checker[link].revisited then
    state[link][frame].marked := true;
    drop(link, kind, extended, truth, DUPLICATE);
    return;
  endif;
  if buffer[link].count = DEPTH then
    state[link][frame].marked := true;
    drop(link, kind, extended, truth, OVERFLOW);
    return;
  endif;
  buffer[link].entry[buffer[link].count].channel := channel;
  buffer[link].entry[buffer[link].count].frame := frame;
  buffer[link].entry[buffer[link].count].truth := truth;
  buffer[link].count := buffer[link].count + 1;
  checker[link].seen[channel] := true;
  checker[link].stored_any := true;
  checker[link].last_stored := frame;
end;

procedure advance_front_end(link : Link; last : boolean);
begin
  if last then
    front_end[link].frame := front_end[link].frame + 1;
    front_end[link].open := false;
  else
    front_end[link].open := true;
  endif;
end;

function age(frame : Frame) : Frame;
begin
  if frame > -FAR then
    return frame - 1;
  endif;
  return frame;
end;

procedure release();
var
  was_marked : boolean;
  history : 1 .. HISTORY;
begin
  for link : Link do
    -- read the entries of frame 0 from the head
    while buffer[link].count > 0 & buffer[link].entry[0].frame = 0 do
      assert buffer[link].entry[0].truth = 0 "hit released in another frame";
      outstanding[link] := outstanding[link] - 1;
      for index := 0 to DEPTH - 2 do
        buffer[link].entry[index] := buffer[link].entry[index + 1];
      endfor;
      buffer[link].count := buffer[link].count - 1;
      undefine buffer[link].entry[buffer[link].count];
    end;
    if buffer[link].count > 0 then
      assert buffer[link].entry[0].frame > 0 "buffer head behind the released frame";
    endif;

    -- judge the frame
    was_marked := state[link][0].marked | !state[link][0].in_time | !state[link][0].closed;
    assert !lost[link][0] | was_marked "frame that lost a hit released without a mark";
    history := HISTORY;
    while history > 1 do
      marked[link][history] := marked[link][history - 1];
      history := history - 1;
    end;
    marked[link][1] := was_marked;
    for frame := 0 to HALF - 2 do
      state[link][frame] := state[link][frame + 1];
      lost[link][frame] := lost[link][frame + 1];
    endfor;
    state[link][HALF - 1].in_time := false;
    state[link][HALF - 1].closed := false;
    state[link][HALF - 1].marked := false;
    lost[link][HALF - 1] := false;

    -- A front end never lags more than LAG frames, so one at the limit
    -- gives up its oldest frame instead.
    if front_end[link].frame = -LAG then
      front_end[link].open := false;
    else
      front_end[link].frame := front_end[link].frame - 1;
    endif;

    -- Hold a stale sequence at FAR behind. Every frame it can extend to
    -- then lies more than HALF below the release, so the checker behaves
    -- the same for every older value.
    if checker[link].locked then
      checker[link].current := age(checker[link].current);
    endif;
    if !isundefined(checker[link].seen_frame) then
      checker[link].seen_frame := age(checker[link].seen_frame);
    endif;
    if checker[link].stored_any then
      checker[link].last_stored := age(checker[link].last_stored);
    endif;
    for index := 0 to DEPTH - 1 do
      if index < buffer[link].count then
        buffer[link].entry[index].frame := age(buffer[link].entry[index].frame);
        buffer[link].entry[index].truth := age(buffer[link].entry[index].truth);
      endif;
    endfor;
  endfor;
end;

startstate "reset"
begin
  synced := false;

  for link : Link do
    front_end[link].frame := 0;
    front_end[link].open := false;
    front_end[link].restarted := false;
    unlock(link);
    undefine checker[link].seen_frame;
    for channel : Channel do
      checker[link].seen[channel] := false;
    endfor;
    checker[link].restart := false;
    checker[link].revisited := false;
    checker[link].stored_any := false;
    undefine checker[link].last_stored;
    buffer[link].count := 0;
    undefine buffer[link].entry;
    outstanding[link] := 0;
    for frame : Ahead do
      state[link][frame].in_time := false;
      state[link][frame].closed := false;
      state[link][frame].marked := false;
      lost[link][frame] := false;
    endfor;

    -- Frames before the first release are never released, and a late
    -- record for one of them needs no mark.
    for history := 1 to HISTORY do
      marked[link][history] := true;
    endfor;
  endfor;
end;

-- Take the frame sync while the front ends stand anywhere from LAG behind
-- to LEAD ahead of the first released frame.
ruleset shift : 0 .. LAG do
  rule "frame sync"
    !synced
  ==>
  begin
    synced := true;
    for link : Link do
      if front_end[link].frame - shift < -LAG then
        front_end[link].frame := -LAG;
      else
        front_end[link].frame := front_end[link].frame - shift;
      endif;
    endfor;
  end;
endruleset;

rule "release"
  synced
==>
begin
  release();
end;

ruleset link : Link do

  ruleset channel : Channel; last : boolean do
    rule "send hit"
      front_end[link].frame <= LEAD
    ==>
    begin
      arrive(link, HIT, channel, last, front_end[link].frame);
      advance_front_end(link, last);
    end;

    rule "repeat a hit of the previous frame"
      !front_end[link].open & front_end[link].frame - 1 >= -LAG
    ==>
    begin
      arrive(link, HIT, channel, last, front_end[link].frame - 1);
    end;
  endruleset;

  ruleset last : boolean do
    rule "send empty"
      front_end[link].frame <= LEAD & !front_end[link].open
    ==>
    begin
      arrive(link, EMPTY, 0, last, front_end[link].frame);
      advance_front_end(link, last);
    end;

    rule "send reserved"
      front_end[link].frame <= LEAD
    ==>
    begin
      arrive(link, RESERVED, 0, last, front_end[link].frame);
      advance_front_end(link, last);
    end;
  endruleset;

  rule "send sync"
    front_end[link].frame <= LEAD & !front_end[link].open
  ==>
  begin
    arrive(link, SYNC, 0, false, front_end[link].frame);
  end;

  rule "skip a frame"
    front_end[link].frame <= LEAD
  ==>
  begin
    front_end[link].frame := front_end[link].frame + 1;
    front_end[link].open := false;
  end;

  ruleset back : 1 .. 2 do
    rule "restart one or two frames back"
      !front_end[link].open & !front_end[link].restarted & front_end[link].frame - back >= -LAG
    ==>
    begin
      front_end[link].frame := front_end[link].frame - back;
      front_end[link].restarted := true;
      arrive(link, SYNC, 0, false, front_end[link].frame);
    end;
  endruleset;

endruleset;

invariant "every hit is held or counted"
  forall link : Link do
    outstanding[link] = buffer[link].count
  endforall;

invariant "buffered hits carry their true frame"
  forall link : Link do
    forall index : 0 .. DEPTH - 1 do
      index < buffer[link].count
        -> buffer[link].entry[index].frame = buffer[link].entry[index].truth
    endforall
  endforall;

invariant "buffer in frame order"
  forall link : Link do
    forall index : 1 .. DEPTH - 1 do
      index < buffer[link].count
        -> buffer[link].entry[index - 1].frame <= buffer[link].entry[index].frame
    endforall
  endforall;

invariant "no frame holds two entries of one channel"
  forall link : Link do
    forall index : 1 .. DEPTH - 1 do
      forall other : 0 .. DEPTH - 2 do
        other < index & index < buffer[link].count
          & buffer[link].entry[other].frame = buffer[link].entry[index].frame
          -> buffer[link].entry[other].channel != buffer[link].entry[index].channel
      endforall
    endforall
  endforall;

liveness "buffers drain"
  forall link : Link do buffer[link].count = 0 endforall;
