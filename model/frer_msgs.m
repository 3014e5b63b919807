-- FRER recovery messages over two member paths

const
  SeqSpace : 16;
  HalfSpace : 8;
  History : 4;
  MaxSkew : 3;
  LiveWindow : 5;
  WireLength : 1;
  Slots : 2;
  CutThrough : 1;
  MaxRecords : 8;
  BothLost : 1;
  Aside : 6;
  Standard : 0;
  Strays : 0;
  LateReset : 0;
  QueueDepth : 2;

type
  seq_t : 0 .. SeqSpace - 1;
  dist_t : -HalfSpace .. HalfSpace - 1;
  path_t : scalarset(2);
  slot_t : 0 .. Slots - 1;
  -- records of a context: its ring, then its places aside
  rec_t : 0 .. Slots + Aside - 1;
  wire_index_t : 0 .. WireLength - 1;
  queue_index_t : 0 .. QueueDepth - 1;
  queue_count_t : 0 .. QueueDepth;
  wire_count_t : 0 .. WireLength;

  -- Writer of one frame slot of a path's context
  writer_phase_t : enum { WIdle, WArriving, WEnd, WPassed };

  writer_t : record
    phase : writer_phase_t;
    cut_through : boolean;
    good : boolean;
    admit : boolean;
  end;

  -- Pending record of one frame slot
  record_state_t : enum { RecWait, RecPassed, RecLost, RecCut };

  pending_t : record
    valid : boolean;
    seq : seq_t;
    junior : boolean;
    discarded : boolean;
    state : record_state_t;
    committed : boolean;
  end;

  -- Commit of a good cut-through copy, on its way to the commit queue
  cut_msg_t : record
    valid : boolean;
    seq : seq_t;
  end;

  wire_t : record
    count : wire_count_t;
    frames : array [wire_index_t] of seq_t;
  end;

  -- Commit queue of a context, oldest first
  queue_t : record
    count : queue_count_t;
    seqs : array [queue_index_t] of seq_t;
  end;

var
  -- committed stream state
  recovery : seq_t;
  history : array [0 .. History - 1] of boolean;
  take_any : boolean;

  pending : array [path_t] of array [rec_t] of pending_t;
  writer : array [path_t] of array [slot_t] of writer_t;
  end_slot : array [path_t] of slot_t;
  wire : array [path_t] of wire_t;
  cut : array [path_t] of array [rec_t] of cut_msg_t;
  queue : array [path_t] of queue_t;

  -- ghost state for the checks
  delivered : array [seq_t] of boolean;
  -- numbers in flight when the reset timer set take-any
  exempt : array [seq_t] of boolean;
  -- one stray copy per run, and whether it came
  stray_sent : boolean;

-- Signed distance a - b in the sequence space
function distance(a : seq_t; b : seq_t) : dist_t;
var d : 0 .. SeqSpace - 1;
begin
  d := (a + SeqSpace - b) % SeqSpace;
  if d >= HalfSpace then
    return d - SeqSpace;
  endif;
  return d;
end;

function in_flight(n : seq_t) : boolean;
begin
  for p : path_t do
    for i : wire_index_t do
      if i < wire[p].count & wire[p].frames[i] = n then
        return true;
      endif;
    endfor;
    for r : rec_t do
      if pending[p][r].valid & pending[p][r].seq = n then
        return true;
      endif;
      if cut[p][r].valid & cut[p][r].seq = n then
        return true;
      endif;
    endfor;
    for i : queue_index_t do
      if i < queue[p].count & queue[p].seqs[i] = n then
        return true;
      endif;
    endfor;
  endfor;
  return false;
end;

-- Forget the ghost of numbers with no copy left, to keep the state count down
procedure tidy();
begin
  for n : seq_t do
    if (delivered[n] | exempt[n]) & !in_flight(n) then
      delivered[n] := false;
      exempt[n] := false;
    endif;
  endfor;
end;

function awaiting_end(p : path_t; s : slot_t) : boolean;
begin
  return writer[p][s].phase = WArriving | writer[p][s].phase = WEnd;
end;

function all_idle() : boolean;
begin
  for p : path_t do
    if wire[p].count != 0 | queue[p].count != 0 then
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
  return true;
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
  undefine pending[p][s].committed;
end;

-- Partners of a number on other records go on alone, and lose it when it
-- was committed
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

-- A good cut-through copy of this number is still on its way to the
-- commit queue
function cut_coming(p : path_t; n : seq_t) : boolean;
begin
  for r : rec_t do
    if cut[p][r].valid & cut[p][r].seq = n then
      return true;
    endif;
  endfor;
  return false;
end;

-- A record that starts its wait for a cut-through copy moves to a free
-- place aside of its context, with its commit message if one is on its
-- way, so that its place in the ring serves the next headers
procedure set_aside(p : path_t; s : slot_t);
var moved : boolean;
begin
  moved := false;
  for a : Slots .. Slots + Aside - 1 do
    if !moved & !pending[p][a].valid then
      assert !cut[p][a].valid "commit message aside without its record";
      pending[p][a] := pending[p][s];
      cut[p][a] := cut[p][s];
      free_pending(p, s);
      cut[p][s].valid := false;
      undefine cut[p][s].seq;
      moved := true;
    endif;
  endfor;
end;

-- Commit a number into the committed state (vector recovery)
procedure commit(n : seq_t);
var d : dist_t;
begin
  if take_any then
    take_any := false;
    recovery := n;
    for i : 0 .. History - 1 do
      history[i] := (i = 0);
    endfor;
  else
    d := distance(n, recovery);
    if d > 0 then
      for i := History - 1 to 0 by -1 do
        if i >= d then
          history[i] := history[i - d];
        else
          history[i] := false;
        endif;
      endfor;
      history[0] := true;
      recovery := n;
    elsif d > -History then
      assert !history[-d] "commit of a committed number";
      history[-d] := true;
    endif;
  endif;
end;

-- Records in use on both paths, which a run may bound to keep its state
-- count down
function records_in_use() : 0 .. 2 * (Slots + Aside);
var count : 0 .. 2 * (Slots + Aside);
begin
  count := 0;
  for p : path_t do
    for s : rec_t do
      if pending[p][s].valid then
        count := count + 1;
      endif;
    endfor;
  endfor;
  return count;
end;

-- A context receives one frame at a time, so its next header follows the
-- end of its last frame
function frame_arriving(p : path_t) : boolean;
begin
  return exists s : slot_t do writer[p][s].phase = WArriving endexists;
end;

-- The context's oldest frame is a parked copy whose end waits for the
-- outcome of its accepted copy
function parked_waiting(p : path_t) : boolean;
begin
  return !isundefined(end_slot[p]) & writer[p][end_slot[p]].phase = WEnd &
    pending[p][end_slot[p]].valid & pending[p][end_slot[p]].junior &
    pending[p][end_slot[p]].state != RecLost;
end;

-- Frames of the context behind its oldest one that still await their ends
function frames_behind(p : path_t) : 0 .. Slots;
var count : 0 .. Slots;
begin
  count := 0;
  if isundefined(end_slot[p]) then
    return 0;
  endif;
  for s : slot_t do
    if s != end_slot[p] & awaiting_end(p, s) then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

-- Move the end port on to the next frame in slot order that awaits its end
procedure next_end(p : path_t; s : slot_t);
begin
  undefine end_slot[p];
  for k : 0 .. Slots - 1 do
    if k > 0 & isundefined(end_slot[p]) & awaiting_end(p, (s + k) % Slots) then
      end_slot[p] := (s + k) % Slots;
    endif;
  endfor;
end;

-- Turn a context's ring one place after a record is taken, so that its
-- next record is always 0. States that differ only in where the ring
-- starts then have one form.
procedure turn_ring(p : path_t);
var first_pending : pending_t;
    first_writer : writer_t;
    first_cut : cut_msg_t;
begin
  first_pending := pending[p][0];
  first_writer := writer[p][0];
  first_cut := cut[p][0];
  for s : slot_t do
    if s + 1 < Slots then
      pending[p][s] := pending[p][s + 1];
      writer[p][s] := writer[p][s + 1];
      cut[p][s] := cut[p][s + 1];
    endif;
  endfor;
  pending[p][Slots - 1] := first_pending;
  writer[p][Slots - 1] := first_writer;
  cut[p][Slots - 1] := first_cut;
  if !isundefined(end_slot[p]) then
    end_slot[p] := (end_slot[p] + Slots - 1) % Slots;
  endif;
end;

-- Header: check a copy against the pending records and the committed state.
-- A header waits while its context's next record is busy with anything but
-- a wait for a cut-through copy, because those outcomes come within a few
-- cycles and a frame takes longer.
ruleset p : path_t; ct : boolean do
  rule "header"
    (CutThrough = 1 | !ct) & !frame_arriving(p) & records_in_use() < MaxRecords &
    wire[p].count > 0 & writer[p][0].phase = WIdle &
    (!pending[p][0].valid | pending[p][0].state = RecCut)
  ==>
  var n : seq_t;
      s : slot_t;
      g : slot_t;
      matches : 0 .. 2 * (Slots + Aside);
      partner_lost : boolean;
      accept : boolean;
      park : boolean;
      seen : boolean;
      busy : boolean;
      d : dist_t;
      rogue_ahead : boolean;
  begin
    n := wire[p].frames[0];
    for i : wire_index_t do
      if i + 1 < wire[p].count then
        wire[p].frames[i] := wire[p].frames[i + 1];
      endif;
    endfor;
    wire[p].count := wire[p].count - 1;
    undefine wire[p].frames[wire[p].count];

    -- a second frame behind a waiting parked copy gives that copy up: it
    -- is discarded and its accepted copy keeps its role
    if parked_waiting(p) & frames_behind(p) >= 1 then
      g := end_slot[p];
      next_end(p, g);
      free_pending(p, g);
      clear_writer(p, g);
    endif;

    -- the next record can only be busy with a wait kept in the ring,
    -- because every place aside was taken when it started
    s := 0;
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

    accept := false;
    park := false;
    seen := false;
    rogue_ahead := false;
    if !take_any then
      d := distance(n, recovery);
      seen := d <= 0 & d > -History & history[-d];
      -- a number History or more ahead is rogue under the rule of IEEE
      -- 802.1CB, and from HalfSpace - History on under the restart rule
      rogue_ahead := (Standard = 1 & d >= History) | d >= HalfSpace - History;
    endif;
    if busy then
      -- discarded, not counted, and the path loses the number
    elsif matches >= 2 | partner_lost | seen then
      -- duplicate
    elsif rogue_ahead then
      -- rogue, and the number is lost
    elsif matches = 1 then
      park := true;
    elsif take_any then
      accept := true;
    elsif d > -History then
      -- with the restart rule every number ahead is new, and its commit
      -- restarts the window there
      accept := true;
    endif;

    if !accept & !park then
      -- a copy may be dropped only when its number was delivered. After a
      -- stray number restarted the window, the numbers it left behind are
      -- rogue and lost, as the restart rule intends.
      assert delivered[n] | busy | rogue_ahead | stray_sent | exempt[n]
        "a copy of an undelivered number was dropped";
    endif;
    if !busy then
      -- the end port sends ends in frame order, and a discarded copy holds
      -- its record until its end
      if isundefined(end_slot[p]) then
        end_slot[p] := s;
      endif;
      pending[p][s].valid := true;
      pending[p][s].seq := n;
      pending[p][s].junior := park;
      pending[p][s].discarded := !accept & !park;
      pending[p][s].state := RecWait;
      pending[p][s].committed := false;
      writer[p][s].phase := WArriving;
      -- only an accepted copy may cut through
      writer[p][s].cut_through := accept & ct;
      turn_ring(p);
    endif;
    tidy();
  end;
endruleset;

-- End message: verdict from the record state
-- A parked copy that ends bad is released at its end and does not wait
function end_allowed(p : path_t) : boolean;
begin
  return !isundefined(end_slot[p]) &
    writer[p][end_slot[p]].phase = WEnd &
    (!pending[p][end_slot[p]].valid |
     !pending[p][end_slot[p]].junior |
     pending[p][end_slot[p]].state = RecLost |
     !writer[p][end_slot[p]].good);
end;

procedure end_message(p : path_t);
var s : slot_t;
    n : seq_t;
    pass : boolean;
begin
    s := end_slot[p];
    next_end(p, s);
    assert pending[p][s].valid "end message without a pending record";
    assert pending[p][s].state != RecPassed "end message for a passed copy";
    n := pending[p][s].seq;
    -- a good copy whose number a restart left behind the window is rogue
    pass := writer[p][s].good & pending[p][s].state = RecWait &
      !pending[p][s].discarded & (take_any | distance(n, recovery) > -History);
    -- a good copy that admission would take is discarded only once its
    -- number was delivered
    assert pass | !writer[p][s].good | !writer[p][s].admit | delivered[n] | stray_sent |
      exempt[n]
      "a good copy of an undelivered number was discarded";
    if pass then
      pending[p][s].state := RecPassed;
    elsif writer[p][s].good & writer[p][s].cut_through & !pending[p][s].committed then
      -- the stored frame was truncated or refused, so the record waits for a
      -- cut-through copy. A frame that ends bad stomps every cut-through
      -- copy, so its record is released at its end.
      pending[p][s].state := RecCut;
    else
      -- a senior that ends bad lets its junior go on alone. A discarded
      -- copy is no partner.
      if !pending[p][s].junior & !pending[p][s].discarded then
        release_partners(p, s, n, false);
      endif;
      free_pending(p, s);
    endif;

    -- verdict
    if pass then
      writer[p][s].phase := WPassed;
      undefine writer[p][s].good;
    else
      clear_writer(p, s);
      if pending[p][s].valid then
        set_aside(p, s);
      endif;
    endif;
end;

-- End messages leave each context in frame order. A junior copy's end
-- message is not taken while its senior is pending.
ruleset p : path_t do
  rule "end message"
    end_allowed(p)
  ==>
  begin
    end_message(p);
    tidy();
  end;
endruleset;

-- Frame end on the path: good or bad, and whether admission would take it
-- of the stored frame, and whether a cut-through copy leaves good. A frame
-- that cuts through has no stored copy to admit, and its cut-through copy
-- can leave good while the stored frame is truncated or refused.
ruleset p : path_t; s : slot_t; good : boolean; admit : boolean; cut_good : boolean do
  rule "frame ends"
    writer[p][s].phase = WArriving & (good | !admit) & (good | !cut_good) &
    (!writer[p][s].cut_through | !admit) & (writer[p][s].cut_through | !cut_good) &
    (!pending[p][s].discarded | !good)
  ==>
  begin
    writer[p][s].phase := WEnd;
    writer[p][s].good := good;
    if good then
      writer[p][s].admit := admit;
    endif;
    -- a good cut-through copy is on the wire, and its commit follows
    if cut_good then
      deliver(pending[p][s].seq);
      assert !cut[p][s].valid "two cut-through commits of one slot";
      cut[p][s].valid := true;
      cut[p][s].seq := pending[p][s].seq;
    endif;
    -- an end message that can go at once does, to keep the state count down
    if end_allowed(p) & end_slot[p] = s then
      end_message(p);
    endif;
    tidy();
  end;
endruleset;

-- Enqueue of a passed copy, then its done message: commit or release
ruleset p : path_t; s : slot_t do
  rule "enqueue and done"
    writer[p][s].phase = WPassed
  ==>
  var n : seq_t;
  begin
    assert pending[p][s].valid & pending[p][s].state = RecPassed
      "done message for a copy that did not pass";
    n := pending[p][s].seq;
    if writer[p][s].admit then
      deliver(n);
      if !pending[p][s].committed then
        commit(n);
      endif;
    endif;
    if !writer[p][s].admit & writer[p][s].cut_through & !pending[p][s].committed then
      -- no stored copy admitted, so the record waits for a cut-through copy
      pending[p][s].state := RecCut;
      set_aside(p, s);
    else
      release_partners(p, s, n, writer[p][s].admit);
      free_pending(p, s);
    endif;
    clear_writer(p, s);
    tidy();
  end;
endruleset;

-- Report of a good cut-through copy to its context's commit queue, before
-- or after the frame's end message. It waits for room, because the queue
-- never replaces a commit.
ruleset p : path_t; s : rec_t do
  rule "cut-through report"
    cut[p][s].valid & queue[p].count < QueueDepth
  ==>
  begin
    queue[p].seqs[queue[p].count] := cut[p][s].seq;
    queue[p].count := queue[p].count + 1;
    cut[p][s].valid := false;
    undefine cut[p][s].seq;
  end;
endruleset;

-- Outcome lane takes the oldest commit of a context. The accepted record of
-- the number, not yet committed, commits it, and a commit with nothing to
-- commit is dropped.
ruleset p : path_t do
  rule "cut-through commit"
    queue[p].count > 0
  ==>
  var n : seq_t;
  begin
    n := queue[p].seqs[0];
    for i : queue_index_t do
      if i + 1 < queue[p].count then
        queue[p].seqs[i] := queue[p].seqs[i + 1];
      endif;
    endfor;
    queue[p].count := queue[p].count - 1;
    undefine queue[p].seqs[queue[p].count];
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
    tidy();
  end;
endruleset;

-- A commit of this number waits in the context's queue
function commit_waits(p : path_t; n : seq_t) : boolean;
begin
  for i : queue_index_t do
    if i < queue[p].count & queue[p].seqs[i] = n then
      return true;
    endif;
  endfor;
  return false;
end;

-- The wait of a record for a cut-through copy runs out. Every good copy
-- reaches the commit queue well inside the wait, and the release is held
-- while the record's own commit waits there.
ruleset p : path_t; s : rec_t do
  rule "cut-through wait ends"
    pending[p][s].valid & pending[p][s].state = RecCut &
    !cut_coming(p, pending[p][s].seq) & !commit_waits(p, pending[p][s].seq)
  ==>
  begin
    release_partners(p, s, pending[p][s].seq, false);
    free_pending(p, s);
    tidy();
  end;
endruleset;

-- Source: send the next number on both paths, each copy may be lost.
-- Numbers are stored relative to the next number, which is always 0, so
-- every state has one canonical form and every window straddles zero.
procedure shift_down(var n : seq_t);
begin
  n := (n + SeqSpace - 1) % SeqSpace;
end;

function may_send() : boolean;
begin
  if !take_any & distance(0, recovery) >= LiveWindow then
    return false;
  endif;
  for p : path_t do
    if wire[p].count = WireLength then
      return false;
    endif;
    -- bound the skew: no copy on a wire, still arriving or with its end
    -- not yet taken is older than MaxSkew numbers
    if wire[p].count > 0 & distance(0, wire[p].frames[0]) > MaxSkew then
      return false;
    endif;
    for s : slot_t do
      if awaiting_end(p, s) & distance(0, pending[p][s].seq) > MaxSkew then
        return false;
      endif;
    endfor;
    for s : rec_t do
      if pending[p][s].valid & distance(0, pending[p][s].seq) >= LiveWindow then
        return false;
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
  return true;
end;

-- copies is 2 for both paths, 1 for path p alone and 0 for none
ruleset p : path_t; copies : 0 .. 2 do
  rule "send"
    may_send() & (BothLost = 1 | copies > 0)
  ==>
  var keep_delivered : boolean;
      keep_exempt : boolean;
  begin
    -- the number LiveWindow behind can no longer arrive
    assert !in_flight(SeqSpace - LiveWindow) "a copy outlived the live window";
    delivered[SeqSpace - LiveWindow] := false;
    exempt[SeqSpace - LiveWindow] := false;

    for q : path_t do
      if copies = 2 | (copies = 1 & q = p) then
        wire[q].frames[wire[q].count] := 0;
        wire[q].count := wire[q].count + 1;
      endif;
    endfor;

    -- renumber
    for p : path_t do
      for i : wire_index_t do
        if i < wire[p].count then
          shift_down(wire[p].frames[i]);
        endif;
      endfor;
      for s : rec_t do
        if pending[p][s].valid then
          shift_down(pending[p][s].seq);
        endif;
        if cut[p][s].valid then
          shift_down(cut[p][s].seq);
        endif;
      endfor;
      for i : queue_index_t do
        if i < queue[p].count then
          shift_down(queue[p].seqs[i]);
        endif;
      endfor;
    endfor;
    if !take_any then
      shift_down(recovery);
    endif;
    keep_delivered := delivered[0];
    keep_exempt := exempt[0];
    for n : 0 .. SeqSpace - 2 do
      delivered[n] := delivered[n + 1];
      exempt[n] := exempt[n + 1];
    endfor;
    delivered[SeqSpace - 1] := keep_delivered;
    exempt[SeqSpace - 1] := keep_exempt;
    tidy();
  end;
endruleset;

-- Stray copy: a good frame on path p whose R-tag carries a number k ahead
-- of R, once per run
ruleset p : path_t; k : 1 .. HalfSpace - 1 do
  rule "stray"
    Strays = 1 & !stray_sent & !take_any & k >= History & wire[p].count < WireLength
  ==>
  begin
    stray_sent := true;
    wire[p].frames[wire[p].count] := (recovery + k) % SeqSpace;
    wire[p].count := wire[p].count + 1;
  end;
endruleset;

-- Reset timer, a visit of the sweep. Without LateReset it fires only when
-- no copy is in flight. With it, the numbers then in flight may pass again
-- or be lost, as take-any allows, so the checks leave them out.
rule "reset timer"
  !take_any & (all_idle() | LateReset = 1)
==>
begin
  take_any := true;
  undefine recovery;
  undefine history;
  for n : seq_t do
    if in_flight(n) then
      exempt[n] := true;
    endif;
    delivered[n] := false;
  endfor;
end;

startstate
begin
  undefine recovery;
  undefine history;
  take_any := true;
  for p : path_t do
    undefine end_slot[p];
    wire[p].count := 0;
    undefine wire[p].frames;
    for s : rec_t do
      free_pending(p, s);
      cut[p][s].valid := false;
      undefine cut[p][s].seq;
    endfor;
    queue[p].count := 0;
    undefine queue[p].seqs;
    for s : slot_t do
      clear_writer(p, s);
    endfor;
  endfor;
  for n : seq_t do
    delivered[n] := false;
    exempt[n] := false;
  endfor;
  stray_sent := false;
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
