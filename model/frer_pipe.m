-- FRER lanes, cycle by cycle

const
  SeqSpace : 16;
  HalfSpace : 8;
  History : 2;
  MaxSkew : 1;
  LiveWindow : 3;
  Slots : 1;
  CutThrough : 1;
  MaxRecords : 4;
  BothLost : 1;
  Aside : 6;
  Standard : 0;
  LaneDepth : 3;
  QueueDepth : 2;

type
  seq_t : 0 .. SeqSpace - 1;
  dist_t : -HalfSpace .. HalfSpace - 1;
  path_t : scalarset(2);
  slot_t : 0 .. Slots - 1;
  -- records of a context: its ring, then its places aside
  rec_t : 0 .. Slots + Aside - 1;
  stage_t : 0 .. LaneDepth - 1;
  queue_index_t : 0 .. QueueDepth - 1;
  queue_count_t : 0 .. QueueDepth;

  -- Writer of one frame slot of a path's context
  writer_phase_t : enum {
    WIdle,      -- free
    WArriving,  -- frame arriving with a record
    WEnd,       -- end message offered
    WVerdict,   -- good end taken by the outcome lane, awaiting the verdict
    WPassed,    -- passed, to be enqueued
    WDone       -- done message offered
  };

  writer_t : record
    phase : writer_phase_t;
    cut_through : boolean;
    good : boolean;
    admit : boolean;
  end;

  record_state_t : enum { RecWait, RecPassed, RecLost, RecCut };

  pending_t : record
    valid : boolean;
    seq : seq_t;
    junior : boolean;
    discarded : boolean;
    state : record_state_t;
    cut_through : boolean;
    committed : boolean;
  end;

  -- Commit of a good cut-through copy, on its way to the commit queue
  cut_msg_t : record
    valid : boolean;
    seq : seq_t;
  end;

  queue_t : record
    count : queue_count_t;
    seqs : array [queue_index_t] of seq_t;
  end;

  row_t : record
    recovery : seq_t;
    history : array [0 .. History - 1] of boolean;
    take_any : boolean;
  end;

  op_kind_t : enum { OpEnd, OpDone, OpCommit };

  -- Operation of the outcome lane, applied when it leaves the last stage
  op_t : record
    valid : boolean;
    kind : op_kind_t;
    path : path_t;
    slot : slot_t;  -- end and done
    seq : seq_t;    -- commit of a cut-through copy
  end;

  wire_t : record
    full : boolean;
    seq : seq_t;
  end;

var
  row : row_t;
  lane : array [stage_t] of op_t;

  pending : array [path_t] of array [rec_t] of pending_t;
  writer : array [path_t] of array [slot_t] of writer_t;
  next_slot : array [path_t] of slot_t;
  end_slot : array [path_t] of slot_t;
  wire : array [path_t] of wire_t;
  cut : array [path_t] of array [rec_t] of cut_msg_t;
  queue : array [path_t] of queue_t;

  -- ghost state for the checks
  delivered : array [seq_t] of boolean;

function distance(a : seq_t; b : seq_t) : dist_t;
var d : 0 .. SeqSpace - 1;
begin
  d := (a + SeqSpace - b) % SeqSpace;
  if d >= HalfSpace then
    return d - SeqSpace;
  endif;
  return d;
end;

function lane_empty() : boolean;
begin
  return forall i : stage_t do !lane[i].valid endforall;
end;

-- A commit of this number for context p is in the outcome lane
function commit_in_lane(p : path_t; n : seq_t) : boolean;
begin
  return exists i : stage_t do
    lane[i].valid & lane[i].kind = OpCommit & lane[i].path = p & lane[i].seq = n
  endexists;
end;

function commit_queued(p : path_t; n : seq_t) : boolean;
begin
  return exists i : queue_index_t do
    i < queue[p].count & queue[p].seqs[i] = n
  endexists;
end;

function in_flight(n : seq_t) : boolean;
begin
  for p : path_t do
    if wire[p].full & wire[p].seq = n then
      return true;
    endif;
    for s : rec_t do
      if pending[p][s].valid & pending[p][s].seq = n then
        return true;
      endif;
      if cut[p][s].valid & cut[p][s].seq = n then
        return true;
      endif;
    endfor;
    if commit_queued(p, n) | commit_in_lane(p, n) then
      return true;
    endif;
  endfor;
  return false;
end;

procedure tidy();
begin
  for n : seq_t do
    if delivered[n] & !in_flight(n) then
      delivered[n] := false;
    endif;
  endfor;
end;

function awaiting_end(p : path_t; s : slot_t) : boolean;
begin
  return writer[p][s].phase = WArriving | writer[p][s].phase = WEnd;
end;

-- The end port moves on to the next frame in slot order that still awaits
-- its end, if any
procedure next_end(p : path_t; s : slot_t);
begin
  undefine end_slot[p];
  for k : 0 .. Slots - 1 do
    if k > 0 & isundefined(end_slot[p]) & awaiting_end(p, (s + k) % Slots) then
      end_slot[p] := (s + k) % Slots;
    endif;
  endfor;
end;

function all_idle() : boolean;
begin
  for p : path_t do
    if wire[p].full | queue[p].count != 0 then
      return false;
    endif;
    for r : rec_t do
      if pending[p][r].valid | cut[p][r].valid then
        return false;
      endif;
    endfor;
    for s : slot_t do
      if writer[p][s].phase != WIdle then
        return false;
      endif;
    endfor;
  endfor;
  return lane_empty();
end;

procedure deliver(n : seq_t);
begin
  assert !delivered[n] "sequence number delivered twice";
  delivered[n] := true;
end;

procedure clear_writer(p : path_t; s : slot_t);
begin
  writer[p][s].phase := WIdle;
  undefine writer[p][s].cut_through;
  undefine writer[p][s].good;
  undefine writer[p][s].admit;
end;

procedure free_pending(p : path_t; s : rec_t);
begin
  pending[p][s].valid := false;
  undefine pending[p][s].seq;
  undefine pending[p][s].junior;
  undefine pending[p][s].discarded;
  undefine pending[p][s].state;
  undefine pending[p][s].cut_through;
  undefine pending[p][s].committed;
end;

procedure clear_op(var op : op_t);
begin
  op.valid := false;
  undefine op.kind;
  undefine op.path;
  undefine op.slot;
  undefine op.seq;
end;

-- Partners of a number on other records go on alone, and lose it when it
-- was committed. A discarded copy is no partner.
procedure release_partners(p : path_t; s : rec_t; n : seq_t; committed : boolean);
begin
  for q : path_t do
    for r : rec_t do
      if pending[q][r].valid & pending[q][r].seq = n & !pending[q][r].discarded &
         !(q = p & r = s) then
        pending[q][r].junior := false;
        if committed then
          pending[q][r].state := RecLost;
        endif;
      endif;
    endfor;
  endfor;
end;

procedure commit(n : seq_t);
var d : dist_t;
begin
  if row.take_any then
    row.take_any := false;
    row.recovery := n;
    for i : 0 .. History - 1 do
      row.history[i] := (i = 0);
    endfor;
  else
    d := distance(n, row.recovery);
    if d > 0 then
      for i := History - 1 to 0 by -1 do
        if i >= d then
          row.history[i] := row.history[i - d];
        else
          row.history[i] := false;
        endif;
      endfor;
      row.history[0] := true;
      row.recovery := n;
    elsif d > -History then
      assert !row.history[-d] "commit of a committed number";
      row.history[-d] := true;
    endif;
  endif;
end;

-- A record that starts its wait for a cut-through copy moves to a free
-- place aside of its context, with its report if one is on its way, so
-- that its place in the ring serves the next headers
procedure set_aside(p : path_t; s : rec_t);
var moved : boolean;
begin
  moved := false;
  for a : Slots .. Slots + Aside - 1 do
    if s < Slots & !moved & !pending[p][a].valid then
      assert !cut[p][a].valid "report aside without its record";
      pending[p][a] := pending[p][s];
      cut[p][a] := cut[p][s];
      free_pending(p, s);
      cut[p][s].valid := false;
      undefine cut[p][s].seq;
      moved := true;
    endif;
  endfor;
end;

-- Records in use on both paths, which a run may bound to keep its state
-- count down
function records_in_use() : 0 .. 2 * (Slots + Aside);
var count : 0 .. 2 * (Slots + Aside);
begin
  count := 0;
  for q : path_t do
    for r : rec_t do
      if pending[q][r].valid then
        count := count + 1;
      endif;
    endfor;
  endfor;
  return count;
end;

-- Header lane: check a copy against the committed state and the records,
-- and make its record. A header waits while its slot's record is busy with
-- anything but a wait for a cut-through copy, because those outcomes come
-- within a few cycles and a frame takes longer.
function header_possible(p : path_t) : boolean;
begin
  return records_in_use() < MaxRecords & wire[p].full &
         writer[p][next_slot[p]].phase = WIdle &
         (!pending[p][next_slot[p]].valid | pending[p][next_slot[p]].state = RecCut);
end;

procedure header(p : path_t; ct : boolean);
var n : seq_t;
    s : slot_t;
    matches : 0 .. 2 * (Slots + Aside);
    partner_lost : boolean;
    seen : boolean;
    busy : boolean;
    rogue_ahead : boolean;
    accept : boolean;
    park : boolean;
    d : dist_t;
begin
  n := wire[p].seq;
  wire[p].full := false;
  undefine wire[p].seq;
  s := next_slot[p];
  -- the next record can only be busy with a wait kept in the ring,
  -- because every place aside was taken when it started
  busy := pending[p][s].valid;
  matches := 0;
  partner_lost := false;
  for q : path_t do
    for r : rec_t do
      if pending[q][r].valid & pending[q][r].seq = n & !pending[q][r].discarded then
        matches := matches + 1;
        if pending[q][r].state = RecLost then
          partner_lost := true;
        endif;
      endif;
    endfor;
  endfor;
  seen := false;
  rogue_ahead := false;
  if !row.take_any then
    d := distance(n, row.recovery);
    seen := d <= 0 & d > -History & row.history[-d];
    -- a number History or more ahead is rogue under the rule of IEEE
    -- 802.1CB, and from HalfSpace - History on under the restart rule
    rogue_ahead := (Standard = 1 & d >= History) | d >= HalfSpace - History;
  endif;
  accept := false;
  park := false;
  if busy | matches >= 2 | partner_lost | seen | rogue_ahead then
  elsif matches = 1 then
    park := true;
  elsif row.take_any | d > -History then
    accept := true;
  endif;
  if !accept & !park then
    assert delivered[n] | busy | rogue_ahead "a copy of an undelivered number was dropped";
  endif;
  if !busy then
    next_slot[p] := (s + 1) % Slots;
    if isundefined(end_slot[p]) then
      end_slot[p] := s;
    endif;
    pending[p][s].valid := true;
    pending[p][s].seq := n;
    pending[p][s].junior := park;
    pending[p][s].discarded := !accept & !park;
    pending[p][s].state := RecWait;
    pending[p][s].committed := false;
    -- only an accepted copy may cut through, and its record learns that
    -- from the decision
    pending[p][s].cut_through := accept & ct;
    writer[p][s].phase := WArriving;
    writer[p][s].cut_through := accept & ct;
  endif;
end;

-- A parked copy's good end does not ask for the lane while its accepted
-- copy's outcome is not final
function end_offered(p : path_t) : boolean;
begin
  return !isundefined(end_slot[p]) & writer[p][end_slot[p]].phase = WEnd;
end;

function end_held(p : path_t) : boolean;
var s : slot_t;
begin
  s := end_slot[p];
  return pending[p][s].junior & pending[p][s].state != RecLost & writer[p][s].good;
end;

function done_slot(p : path_t) : slot_t;
var found : slot_t;
begin
  undefine found;
  for s : slot_t do
    if writer[p][s].phase = WDone then
      found := s;
    endif;
  endfor;
  return found;
end;

-- A done message commits when a stored copy was admitted and the number is
-- not yet committed. Every done message waits while a commit of its record
-- is in the outcome lane.
function done_commits(p : path_t) : boolean;
var s : slot_t;
begin
  s := done_slot(p);
  return writer[p][s].admit & !pending[p][s].committed;
end;

function done_offered(p : path_t) : boolean;
var s : slot_t;
begin
  if !exists k : slot_t do writer[p][k].phase = WDone endexists then
    return false;
  endif;
  s := done_slot(p);
  return !commit_in_lane(p, pending[p][s].seq);
end;

-- Messages taken beside the lanes: an end that is not good, a done message
-- that commits nothing, and a wait for a cut-through commit that ran out
procedure side_end(p : path_t);
var s : slot_t;
    n : seq_t;
begin
  s := end_slot[p];
  next_end(p, s);
  assert pending[p][s].valid & pending[p][s].state != RecPassed "bad end without a record";
  n := pending[p][s].seq;
  -- a frame that ends bad stomps every cut-through copy, so its record is
  -- released at its end, and a senior lets its junior go on alone
  if !pending[p][s].junior & !pending[p][s].discarded then
    release_partners(p, s, n, false);
  endif;
  free_pending(p, s);
  clear_writer(p, s);
end;

procedure side_done(p : path_t);
var s : slot_t;
    n : seq_t;
begin
  s := done_slot(p);
  assert pending[p][s].valid & pending[p][s].state = RecPassed
    "done message for a copy that did not pass";
  n := pending[p][s].seq;
  if !writer[p][s].admit & pending[p][s].cut_through & !pending[p][s].committed then
    -- no stored copy admitted, so the record waits for a cut-through copy
    pending[p][s].state := RecCut;
    set_aside(p, s);
  else
    release_partners(p, s, n, pending[p][s].committed);
    free_pending(p, s);
  endif;
  clear_writer(p, s);
end;

-- The wait of a record for a cut-through copy can run out once no good
-- copy of its number is still on its way to the queue, which stands for
-- its 292 cycles from the last word. The release is held while the
-- record's own commit waits in the queue or in the outcome lane.
function wait_may_end(p : path_t; r : rec_t) : boolean;
var n : seq_t;
begin
  if !pending[p][r].valid then
    return false;
  endif;
  if pending[p][r].state != RecCut then
    return false;
  endif;
  n := pending[p][r].seq;
  return !(exists a : rec_t do cut[p][a].valid & cut[p][a].seq = n endexists) &
         !commit_queued(p, n) & !commit_in_lane(p, n);
end;

procedure side_expire(p : path_t; r : rec_t);
begin
  release_partners(p, r, pending[p][r].seq, false);
  free_pending(p, r);
end;

-- Outcome lane: apply the operation that leaves the last stage
procedure apply(var op : op_t);
var p : path_t;
    s : slot_t;
    n : seq_t;
    pass : boolean;
begin
  p := op.path;
  switch op.kind
  case OpEnd:
    s := op.slot;
    assert writer[p][s].phase = WVerdict "verdict not expected";
    assert pending[p][s].valid & pending[p][s].state != RecPassed
      "end message without a waiting record";
    n := pending[p][s].seq;
    -- a good copy whose number a restart left behind the window is rogue
    pass := writer[p][s].good & !pending[p][s].discarded & pending[p][s].state = RecWait &
            (row.take_any | distance(n, row.recovery) > -History);
    assert pass | pending[p][s].discarded | !writer[p][s].admit | delivered[n]
      "a good copy of an undelivered number was discarded";
    if pass then
      pending[p][s].state := RecPassed;
      writer[p][s].phase := WPassed;
    else
      if pending[p][s].cut_through & !pending[p][s].committed &
         pending[p][s].state = RecWait then
        pending[p][s].state := RecCut;
        set_aside(p, s);
      else
        if !pending[p][s].junior & !pending[p][s].discarded then
          release_partners(p, s, n, false);
        endif;
        free_pending(p, s);
      endif;
      clear_writer(p, s);
    endif;
  case OpDone:
    s := op.slot;
    assert pending[p][s].valid & pending[p][s].state = RecPassed
      "committing done message for a copy that did not pass";
    n := pending[p][s].seq;
    if !pending[p][s].committed then
      commit(n);
    endif;
    release_partners(p, s, n, true);
    free_pending(p, s);
  case OpCommit:
    -- the accepted record of the number in the copy's context, not yet
    -- committed, commits it at once
    n := op.seq;
    for r : rec_t do
      if pending[p][r].valid & pending[p][r].seq = n & !pending[p][r].junior &
         !pending[p][r].discarded & pending[p][r].state != RecLost &
         !pending[p][r].committed then
        commit(n);
        pending[p][r].committed := true;
        release_partners(p, r, n, true);
        if pending[p][r].state = RecCut then
          free_pending(p, r);
        endif;
      endif;
    endfor;
  endswitch;
end;

-- One clock cycle, as if in this order: one message taken beside the
-- lanes (side 1 an end that is not good, 2 a done message that commits
-- nothing, 3 the end of record r's wait), then a header of path hp when h
-- is set, then the operation leaving the outcome lane. The lane takes a
-- new operation of path op_p (take 1 a good end, 2 a committing done
-- message, 3 the oldest commit of the queue). ct is the cut-through
-- choice of the header's copy. Unused path and record choices are tied to
-- one value to keep the rule count down.
ruleset side : 0 .. 3; side_p : path_t; r : rec_t; h : boolean; hp : path_t;
        take : 0 .. 3; op_p : path_t; ct : boolean do
  rule "cycle"
    (CutThrough = 1 | !ct) & (h | !ct) &
    (side = 3 | r = 0) &
    (side > 0 | side_p = hp) & (h | hp = op_p) & (take > 0 | op_p = side_p) &
    (side != 1 | (end_offered(side_p) &
                  (!writer[side_p][end_slot[side_p]].good | pending[side_p][end_slot[side_p]].discarded))) &
    (side != 2 | (done_offered(side_p) & !done_commits(side_p))) &
    (side != 3 | wait_may_end(side_p, r)) &
    (!h | header_possible(hp)) &
    (take != 1 | (end_offered(op_p) & writer[op_p][end_slot[op_p]].good & !end_held(op_p) &
                  !pending[op_p][end_slot[op_p]].discarded)) &
    (take != 2 | (done_offered(op_p) & done_commits(op_p))) &
    (take != 3 | queue[op_p].count > 0) &
    -- one message of a context a cycle
    !(side > 0 & side < 3 & take > 0 & take < 3 & side_p = op_p) &
    (side > 0 | h | take > 0 | !lane_empty())
  ==>
  var op : op_t;
      leaving : op_t;
      s : slot_t;
  begin
    -- beside the lanes
    switch side
    case 1:
      side_end(side_p);
    case 2:
      side_done(side_p);
    case 3:
      side_expire(side_p, r);
    else
    endswitch;

    -- header lane
    if h then
      header(hp, ct);
    endif;

    -- outcome lane
    leaving := lane[LaneDepth - 1];
    if leaving.valid then
      apply(leaving);
    endif;
    for i : stage_t do
      if i < LaneDepth - 1 then
        lane[LaneDepth - 1 - i] := lane[LaneDepth - 2 - i];
      endif;
    endfor;
    clear_op(op);
    switch take
    case 1:
      s := end_slot[op_p];
      next_end(op_p, s);
      op.valid := true;
      op.kind := OpEnd;
      op.path := op_p;
      op.slot := s;
      writer[op_p][s].phase := WVerdict;
    case 2:
      s := done_slot(op_p);
      op.valid := true;
      op.kind := OpDone;
      op.path := op_p;
      op.slot := s;
      clear_writer(op_p, s);
    case 3:
      op.valid := true;
      op.kind := OpCommit;
      op.path := op_p;
      op.seq := queue[op_p].seqs[0];
      for i : queue_index_t do
        if i + 1 < queue[op_p].count then
          queue[op_p].seqs[i] := queue[op_p].seqs[i + 1];
        endif;
      endfor;
      queue[op_p].count := queue[op_p].count - 1;
      undefine queue[op_p].seqs[queue[op_p].count];
    else
    endswitch;
    lane[0] := op;
    tidy();
  end;
endruleset;

-- Frame end on the path: good or bad, whether admission would take the
-- stored frame, and whether a cut-through copy leaves good. A frame that
-- cuts through has no stored copy to admit, and its cut-through copy can
-- leave good while the stored frame is refused.
ruleset p : path_t; s : slot_t; good : boolean; admit : boolean; cut_good : boolean do
  rule "frame ends"
    writer[p][s].phase = WArriving & (good | !admit) & (good | !cut_good) &
    (!writer[p][s].cut_through | !admit) & (writer[p][s].cut_through | !cut_good) &
    (!pending[p][s].discarded | !admit)
  ==>
  begin
    writer[p][s].phase := WEnd;
    writer[p][s].good := good;
    writer[p][s].admit := admit;
    -- a good cut-through copy is on the wire, and its report follows
    if cut_good then
      deliver(pending[p][s].seq);
      assert !cut[p][s].valid "two reports of one slot";
      cut[p][s].valid := true;
      cut[p][s].seq := pending[p][s].seq;
    endif;
    tidy();
  end;
endruleset;

-- Report of a good cut-through copy to its context's commit queue, which
-- never replaces a commit
ruleset p : path_t; r : rec_t do
  rule "cut-through report"
    cut[p][r].valid & queue[p].count < QueueDepth
  ==>
  begin
    queue[p].seqs[queue[p].count] := cut[p][r].seq;
    queue[p].count := queue[p].count + 1;
    cut[p][r].valid := false;
    undefine cut[p][r].seq;
  end;
endruleset;

-- Enqueue of a passed copy
ruleset p : path_t; s : slot_t do
  rule "enqueue"
    writer[p][s].phase = WPassed
  ==>
  begin
    if writer[p][s].admit then
      deliver(pending[p][s].seq);
    endif;
    writer[p][s].phase := WDone;
    tidy();
  end;
endruleset;

-- Source, with numbers stored relative to the next one as in the
-- message model
procedure shift_down(var n : seq_t);
begin
  n := (n + SeqSpace - 1) % SeqSpace;
end;

function may_send() : boolean;
begin
  if !row.take_any & distance(0, row.recovery) >= LiveWindow then
    return false;
  endif;
  for p : path_t do
    if wire[p].full then
      return false;
    endif;
    for s : rec_t do
      if pending[p][s].valid & distance(0, pending[p][s].seq) >= LiveWindow then
        return false;
      endif;
      -- the skew bound holds back every copy whose end is not yet taken
      if s < Slots then
        if awaiting_end(p, s) & distance(0, pending[p][s].seq) > MaxSkew then
          return false;
        endif;
      endif;
      if cut[p][s].valid & distance(0, cut[p][s].seq) >= LiveWindow then
        return false;
      endif;
    endfor;
    for i : queue_index_t do
      if i < queue[p].count & distance(0, queue[p].seqs[i]) >= LiveWindow then
        return false;
      endif;
    endfor;
  endfor;
  for i : stage_t do
    if lane[i].valid & lane[i].kind = OpCommit & distance(0, lane[i].seq) >= LiveWindow then
      return false;
    endif;
  endfor;
  return true;
end;

ruleset p : path_t; copies : 0 .. 2 do
  rule "send"
    may_send() & (BothLost = 1 | copies > 0)
  ==>
  var keep_delivered : boolean;
  begin
    assert !in_flight(SeqSpace - LiveWindow) "a copy outlived the live window";
    delivered[SeqSpace - LiveWindow] := false;
    for q : path_t do
      if copies = 2 | (copies = 1 & q = p) then
        wire[q].full := true;
        wire[q].seq := 0;
      endif;
    endfor;
    for q : path_t do
      if wire[q].full then
        shift_down(wire[q].seq);
      endif;
      for s : rec_t do
        if pending[q][s].valid then
          shift_down(pending[q][s].seq);
        endif;
        if cut[q][s].valid then
          shift_down(cut[q][s].seq);
        endif;
      endfor;
      for i : queue_index_t do
        if i < queue[q].count then
          shift_down(queue[q].seqs[i]);
        endif;
      endfor;
    endfor;
    for i : stage_t do
      if lane[i].valid & lane[i].kind = OpCommit then
        shift_down(lane[i].seq);
      endif;
    endfor;
    if !row.take_any then
      shift_down(row.recovery);
    endif;
    keep_delivered := delivered[0];
    for n : 0 .. SeqSpace - 2 do
      delivered[n] := delivered[n + 1];
    endfor;
    delivered[SeqSpace - 1] := keep_delivered;
    tidy();
  end;
endruleset;

-- Reset timer, a visit of the sweep, run only when nothing is in flight
rule "reset timer"
  !row.take_any & all_idle()
==>
begin
  row.take_any := true;
  undefine row.recovery;
  undefine row.history;
end;

startstate
begin
  row.take_any := true;
  undefine row.recovery;
  undefine row.history;
  for i : stage_t do
    clear_op(lane[i]);
  endfor;
  for p : path_t do
    next_slot[p] := 0;
    undefine end_slot[p];
    wire[p].full := false;
    undefine wire[p].seq;
    queue[p].count := 0;
    undefine queue[p].seqs;
    for s : rec_t do
      free_pending(p, s);
      cut[p][s].valid := false;
      undefine cut[p][s].seq;
    endfor;
    for s : slot_t do
      clear_writer(p, s);
    endfor;
  endfor;
  for n : seq_t do
    delivered[n] := false;
  endfor;
end;

function records_of(n : seq_t) : 0 .. 2 * (Slots + Aside);
var count : 0 .. 2 * (Slots + Aside);
begin
  count := 0;
  for p : path_t do
    for s : rec_t do
      if pending[p][s].valid & pending[p][s].seq = n & !pending[p][s].discarded then
        count := count + 1;
      endif;
    endfor;
  endfor;
  return count;
end;

invariant "at most two records per number"
  forall n : seq_t do
    records_of(n) <= 2
  endforall;
