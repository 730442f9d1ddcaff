-- Link messages and frame checker

const
  LINKS : 1;
  CHANNELS : 1;
  MODULUS : 8;
  HALF : 4;
  WINDOW : 2;
  DEPTH : 2;
  LEAD : 4;
  LAG : 5;
  HISTORY : 2;
  FAR : 8;
  HITS_HELD : 4;

type
  Link : scalarset(LINKS);
  Channel : 0 .. CHANNELS - 1;
  Frame : -FAR .. LEAD + 1;
  Extended : -FAR - HALF .. LEAD + HALF;
  Step : -HALF .. HALF - 1;
  Kind : enum { HIT, EMPTY, SYNC, RESERVED };
  Reason : enum { LATE, UNLOCKED, DUPLICATE, PROTOCOL, OVERFLOW };

  LinkRecord : record
    kind : Kind;
    channel : Channel;
    last : boolean;
    frame : Extended;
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
  end;

  Buffer : record
    count : 0 .. DEPTH;
    entry : array [0 .. DEPTH - 1] of LinkRecord;
  end;

  Slot : record
    hit : array [Channel] of boolean;
    truth : array [Channel] of Frame;
    seen : boolean;
    last : boolean;
  end;

  OverflowRange : record
    valid : boolean;
    low : 0 .. HALF - 1;
    high : 0 .. HALF - 1;
  end;

var
  synced : boolean;
  front_end : array [Link] of FrontEnd;
  checker : array [Link] of Checker;
  buffer : array [Link] of Buffer;
  staging : array [0 .. WINDOW - 1] of array [Link] of Slot;
  overflow : array [Link] of OverflowRange;

  -- observers
  outstanding : array [Link] of 0 .. HITS_HELD + 1;
  marked : array [Link] of array [1 .. HISTORY] of boolean;
  overflow_lost : array [Link] of array [0 .. HALF - 1] of boolean;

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

function hits_held(link : Link) : 0 .. HITS_HELD;
var
  count : 0 .. HITS_HELD;
begin
  count := 0;
  for index := 0 to DEPTH - 1 do
    if index < buffer[link].count then
      if buffer[link].entry[index].kind = HIT then
        count := count + 1;
      endif;
    endif;
  endfor;
  for slot := 0 to WINDOW - 1 do
    for channel : Channel do
      if staging[slot][link].hit[channel] then
        count := count + 1;
      endif;
    endfor;
  endfor;
  return count;
end;

procedure unlock(link : Link);
begin
  checker[link].locked := false;
  undefine checker[link].current;
  undefine checker[link].closed;
end;

procedure drop(link : Link; record_ : LinkRecord; reason : Reason);
begin
  if record_.kind = HIT then
    outstanding[link] := outstanding[link] - 1;
  endif;

  -- Check that a late record belongs to a frame marked at its release. A
  -- frame sent again after a restart can be late although it was complete.
  if reason = LATE & !front_end[link].restarted & record_.frame = record_.truth
     & record_.truth < 0 & record_.truth >= -HISTORY then
    assert marked[link][-record_.truth] "late record in a frame released without a mark";
  endif;

  if reason = OVERFLOW & record_.kind = HIT then
    overflow_lost[link][record_.frame] := true;
  endif;
end;

procedure extend_overflow(link : Link; frame : 0 .. HALF - 1);
begin
  if !overflow[link].valid then
    overflow[link].valid := true;
    overflow[link].low := frame;
    overflow[link].high := frame;
  elsif frame < overflow[link].low then
    overflow[link].low := frame;
  elsif frame > overflow[link].high then
    overflow[link].high := frame;
  endif;
end;

procedure arrive(link : Link; kind : Kind; channel : Channel; last : boolean; truth : Frame);
var
  record_ : LinkRecord;
  step : Step;
  extended : Extended;
begin
  record_.kind := kind;
  record_.channel := channel;
  record_.last := last;
  record_.truth := truth;
  if kind = HIT then
    outstanding[link] := outstanding[link] + 1;
  endif;

  -- drop everything until the block has its frame sync
  if !synced then
    drop(link, record_, UNLOCKED);
    return;
  endif;

  -- lock or relock on a sync record
  if kind = SYNC then
    if checker[link].locked then
      if checker[link].current + 1 != truth then
        drop(link, record_, PROTOCOL);
        checker[link].current := truth - 1;
        checker[link].closed := true;
      endif;
    else
      checker[link].locked := true;
      checker[link].current := truth - 1;
      checker[link].closed := true;
    endif;
    return;
  endif;

  if !checker[link].locked then
    drop(link, record_, UNLOCKED);
    return;
  endif;

  -- extend the frame number from the link sequence
  step := step_of(truth, checker[link].current);
  extended := checker[link].current + step;
  record_.frame := extended;

  -- A repeat is a duplicate even when its frame has gone, so that a late
  -- record always belongs to a frame that was marked at its release.
  if extended < -HALF then
    drop(link, record_, LATE);
    unlock(link);
  elsif step < 0 | (step = 0 & checker[link].closed) then
    drop(link, record_, DUPLICATE);
  elsif extended < 0 then
    drop(link, record_, LATE);
  elsif extended >= HALF then
    drop(link, record_, PROTOCOL);
  else
    assert extended = truth "record accepted with a wrong frame";

    -- take the record in sequence
    checker[link].current := extended;
    checker[link].closed := last;

    if kind = RESERVED | (kind = EMPTY & !last) then
      drop(link, record_, PROTOCOL);
    elsif buffer[link].count = DEPTH then
      drop(link, record_, OVERFLOW);
      extend_overflow(link, extended);
    else
      buffer[link].entry[buffer[link].count] := record_;
      buffer[link].count := buffer[link].count + 1;
    endif;
  endif;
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

procedure pop(link : Link);
var
  record_ : LinkRecord;
  frame : 0 .. WINDOW - 1;
begin
  record_ := buffer[link].entry[0];
  for index := 0 to DEPTH - 2 do
    buffer[link].entry[index] := buffer[link].entry[index + 1];
  endfor;
  buffer[link].count := buffer[link].count - 1;
  undefine buffer[link].entry[buffer[link].count];

  if record_.frame < 0 then
    drop(link, record_, LATE);
    return;
  endif;
  frame := record_.frame;

  switch record_.kind
  case HIT:
    if staging[frame][link].hit[record_.channel] then
      drop(link, record_, DUPLICATE);
    else
      staging[frame][link].hit[record_.channel] := true;
      staging[frame][link].truth[record_.channel] := record_.truth;
    endif;
  case EMPTY:
  else
    error "sync or reserved record in the buffer";
  endswitch;

  staging[frame][link].seen := true;
  if record_.last then
    staging[frame][link].last := true;
  endif;
end;

procedure clear_slot(slot : 0 .. WINDOW - 1; link : Link);
begin
  for channel : Channel do
    staging[slot][link].hit[channel] := false;
    undefine staging[slot][link].truth[channel];
  endfor;
  staging[slot][link].seen := false;
  staging[slot][link].last := false;
end;

procedure release();
var
  was_marked : boolean;
  age : 1 .. HISTORY;
begin
  for link : Link do
    -- mark the frame and retire its hits
    was_marked := !staging[0][link].seen | !staging[0][link].last
                  | (overflow[link].valid & overflow[link].low = 0);
    for channel : Channel do
      if staging[0][link].hit[channel] then
        assert staging[0][link].truth[channel] = 0 "hit released in another frame";
        outstanding[link] := outstanding[link] - 1;
      endif;
    endfor;
    assert !overflow_lost[link][0] | was_marked "overflow loss in an unmarked frame";

    age := HISTORY;
    while age > 1 do
      marked[link][age] := marked[link][age - 1];
      age := age - 1;
    end;
    marked[link][1] := was_marked;

    -- close or move the overflow range
    if overflow[link].valid then
      if overflow[link].high = 0 then
        overflow[link].valid := false;
        undefine overflow[link].low;
        undefine overflow[link].high;
      else
        overflow[link].high := overflow[link].high - 1;
        if overflow[link].low > 0 then
          overflow[link].low := overflow[link].low - 1;
        endif;
      endif;
    endif;
    for frame := 0 to HALF - 2 do
      overflow_lost[link][frame] := overflow_lost[link][frame + 1];
    endfor;
    overflow_lost[link][HALF - 1] := false;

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
      if checker[link].current > -FAR then
        checker[link].current := checker[link].current - 1;
      endif;
    endif;

    -- age buffered records, saturating below the mark history
    for index := 0 to DEPTH - 1 do
      if index < buffer[link].count then
        if buffer[link].entry[index].frame > -(HISTORY + 1) then
          buffer[link].entry[index].frame := buffer[link].entry[index].frame - 1;
        endif;
        if buffer[link].entry[index].truth > -(HISTORY + 1) then
          buffer[link].entry[index].truth := buffer[link].entry[index].truth - 1;
        endif;
      endif;
    endfor;

    -- move the staging window
    for slot := 0 to WINDOW - 2 do
      staging[slot][link] := staging[slot + 1][link];
      for channel : Channel do
        if staging[slot][link].hit[channel] then
          staging[slot][link].truth[channel] := staging[slot][link].truth[channel] - 1;
        endif;
      endfor;
    endfor;
    clear_slot(WINDOW - 1, link);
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
    buffer[link].count := 0;
    undefine buffer[link].entry;
    overflow[link].valid := false;
    undefine overflow[link].low;
    undefine overflow[link].high;
    outstanding[link] := 0;

    -- Frames before the first release are never released, and a late
    -- record for one of them needs no mark.
    for age := 1 to HISTORY do
      marked[link][age] := true;
    endfor;
    for frame := 0 to HALF - 1 do
      overflow_lost[link][frame] := false;
    endfor;

    for slot := 0 to WINDOW - 1 do
      clear_slot(slot, link);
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

  rule "restart one frame back"
    !front_end[link].open & !front_end[link].restarted & front_end[link].frame - 1 >= -LAG
  ==>
  begin
    front_end[link].frame := front_end[link].frame - 1;
    front_end[link].restarted := true;
    arrive(link, SYNC, 0, false, front_end[link].frame);
  end;

  rule "pop"
    synced & buffer[link].count > 0 & buffer[link].entry[0].frame < WINDOW
  ==>
  begin
    pop(link);
  end;

endruleset;

invariant "every hit is held, released or counted"
  forall link : Link do
    outstanding[link] = hits_held(link)
  endforall;

invariant "staged hits belong to their slot"
  forall slot : 0 .. WINDOW - 1 do
    forall link : Link do
      forall channel : Channel do
        staging[slot][link].hit[channel] -> staging[slot][link].truth[channel] = slot
      endforall
    endforall
  endforall;

liveness "buffers drain"
  forall link : Link do buffer[link].count = 0 endforall;
