-- FRER per-stream update pipeline, cycle by cycle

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
  BackToBack : 1;
  Standard : 0;

type
  seq_t : 0 .. SeqSpace - 1;
  dist_t : -HalfSpace .. HalfSpace - 1;
  path_t : scalarset(2);
  slot_t : 0 .. Slots - 1;
  -- records of a context: its ring, then its places aside
  rec_t : 0 .. Slots + Aside - 1;

  -- Writer of one frame slot of a path's context
  writer_phase_t : enum {
    WIdle,      -- free
    WHeader,    -- header in the pipeline, awaiting the response
    WArriving,  -- frame arriving with a role
    WEnd,       -- end message offered
    WVerdict,   -- end message taken, awaiting the verdict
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
    state : record_state_t;
    cut_through : boolean;
    committed : boolean;
  end;

  -- Commit message of a good cut-through copy, on its way to FRER
  cut_msg_t : record
    valid : boolean;
    seq : seq_t;
  end;

  -- Stream row: committed recovery state
  row_t : record
    recovery : seq_t;
    history : array [0 .. History - 1] of boolean;
    take_any : boolean;
  end;

  op_kind_t : enum { OpHeader, OpEnd, OpDone, OpCut, OpWaitEnd };

  op_t : record
    valid : boolean;
    kind : op_kind_t;
    path : path_t;
    slot : rec_t;       -- the record for a cut-through commit and a wait end
    seq : seq_t;        -- header and cut-through commit
    good : boolean;     -- end only
    admitted : boolean; -- done only
  end;

  -- Result registered at the end of the execute stage
  result_t : record
    op : op_t;
    row : row_t;
    accept : boolean;
    park : boolean;
    busy : boolean;
    rogue_ahead : boolean;
    pass : boolean;
  end;

  wire_t : record
    full : boolean;
    seq : seq_t;
  end;

var
  -- stream row RAM (one stream) and the rows written in the last two cycles
  ram : row_t;
  written1 : row_t;
  written1_valid : boolean;
  written2 : row_t;
  written2_valid : boolean;

  -- stages: B reads the RAM, C registers the read data, D executes, E
  -- writes the RAM and drives the response or the verdict
  stage_b : op_t;
  stage_c : op_t;
  read_c : row_t;
  read_c_valid : boolean;
  stage_d : op_t;
  read_d : row_t;
  read_d_valid : boolean;
  stage_e : result_t;
  header_last : boolean;

  pending : array [path_t] of array [rec_t] of pending_t;
  writer : array [path_t] of array [slot_t] of writer_t;
  next_slot : array [path_t] of slot_t;
  end_slot : array [path_t] of slot_t;
  wire : array [path_t] of wire_t;
  cut : array [path_t] of array [rec_t] of cut_msg_t;

  -- ghost state for the checks
  committed : row_t;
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

function header_in(var op : op_t; n : seq_t) : boolean;
begin
  return op.valid & op.kind = OpHeader & op.seq = n;
end;

function cut_in(var op : op_t; n : seq_t) : boolean;
begin
  return op.valid & op.kind = OpCut & op.seq = n;
end;

-- The end of the wait of record (p, s) is in the pipeline
function wait_end_in(var op : op_t; p : path_t; s : rec_t) : boolean;
begin
  return op.valid & op.kind = OpWaitEnd & op.path = p & op.slot = s;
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
  endfor;
  return header_in(stage_b, n) | header_in(stage_c, n) | header_in(stage_d, n) |
         cut_in(stage_b, n) | cut_in(stage_c, n) | cut_in(stage_d, n) |
         (stage_e.op.valid & stage_e.op.seq = n);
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
  return writer[p][s].phase = WHeader | writer[p][s].phase = WArriving |
         writer[p][s].phase = WEnd;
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

function pipeline_empty() : boolean;
begin
  return !stage_b.valid & !stage_c.valid & !stage_d.valid & !stage_e.op.valid &
         !written1_valid & !written2_valid;
end;

function all_idle() : boolean;
begin
  for p : path_t do
    if wire[p].full then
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
  return pipeline_empty();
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
  undefine pending[p][s].state;
  undefine pending[p][s].cut_through;
  undefine pending[p][s].committed;
end;

-- Partners of a number on other records go on alone, and lose it when it
-- was committed
procedure release_partners(p : path_t; s : rec_t; n : seq_t; committed : boolean);
begin
  for q : path_t do
    for r : rec_t do
      if pending[q][r].valid & pending[q][r].seq = n & !(q = p & r = s) then
        pending[q][r].junior := false;
        if committed then
          pending[q][r].state := RecLost;
        endif;
      endif;
    endfor;
  endfor;
end;

procedure clear_op(var op : op_t);
begin
  op.valid := false;
  undefine op.kind;
  undefine op.path;
  undefine op.slot;
  undefine op.seq;
  undefine op.good;
  undefine op.admitted;
end;

procedure clear_result(var result : result_t);
begin
  clear_op(result.op);
  undefine result.row;
  undefine result.accept;
  undefine result.park;
  undefine result.busy;
  undefine result.rogue_ahead;
  undefine result.pass;
end;

procedure commit(var row : row_t; n : seq_t);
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

-- A record that starts its wait for a cut-through copy moves to its
-- context's place aside when that is free, with its commit message if one
-- is on its way, so that its place in the ring serves the next headers
procedure set_aside(p : path_t; s : rec_t);
var moved : boolean;
begin
  moved := false;
  for a : Slots .. Slots + Aside - 1 do
    if s < Slots & !moved & !pending[p][a].valid then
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

-- Execute stage: one operation against the row and the records
procedure execute(var op : op_t; var row : row_t; var result : result_t);
var matches : 0 .. 2 * (Slots + Aside);
    partner_lost : boolean;
    seen : boolean;
    d : dist_t;
    n : seq_t;
    p : path_t;
    s : rec_t;
begin
  result.op := op;
  result.accept := false;
  result.park := false;
  result.busy := false;
  result.rogue_ahead := false;
  result.pass := false;
  p := op.path;
  s := op.slot;
  switch op.kind
  case OpHeader:
    n := op.seq;
    -- the next record can only be busy with a wait kept in the ring,
    -- because every place aside was taken when it started
    result.busy := pending[p][s].valid;
    matches := 0;
    partner_lost := false;
    for q : path_t do
      for r : rec_t do
        if pending[q][r].valid & pending[q][r].seq = n then
          matches := matches + 1;
          if pending[q][r].state = RecLost then
            partner_lost := true;
          endif;
        endif;
      endfor;
    endfor;
    seen := false;
    if !row.take_any then
      d := distance(n, row.recovery);
      seen := d <= 0 & d > -History & row.history[-d];
      -- a number History or more ahead is rogue under the rule of IEEE
      -- 802.1CB, and from HalfSpace - History on under the restart rule
      result.rogue_ahead := (Standard = 1 & d >= History) | d >= HalfSpace - History;
    endif;
    if result.busy then
      -- discarded, not counted, and the path loses the number
    elsif matches >= 2 | partner_lost | seen then
      -- duplicate
    elsif result.rogue_ahead then
      -- rogue, and the number is lost
    elsif matches = 1 then
      result.park := true;
    elsif row.take_any then
      result.accept := true;
    elsif d > -History then
      -- every number ahead is new, and its commit restarts the window there
      result.accept := true;
    endif;
    if result.accept | result.park then
      pending[p][s].valid := true;
      pending[p][s].seq := n;
      pending[p][s].junior := result.park;
      pending[p][s].state := RecWait;
      pending[p][s].cut_through := false;
      pending[p][s].committed := false;
    endif;
  case OpEnd:
    assert pending[p][s].valid "end message without a pending record";
    assert pending[p][s].state != RecPassed "end message for a passed copy";
    assert !pending[p][s].junior | pending[p][s].state = RecLost | !op.good
      "good end of a junior copy taken while its senior is pending";
    n := pending[p][s].seq;
    result.op.seq := n;
    result.pass := op.good & pending[p][s].state = RecWait;
    if result.pass then
      pending[p][s].state := RecPassed;
    elsif op.good & pending[p][s].cut_through & !pending[p][s].committed then
      -- the stored frame was truncated or refused, so the record waits for a
      -- cut-through copy. A frame that ends bad stomps every cut-through
      -- copy, so its record is released at its end.
      pending[p][s].state := RecCut;
      set_aside(p, s);
    else
      -- a senior that ends bad lets its junior go on alone
      if !pending[p][s].junior then
        release_partners(p, s, n, false);
      endif;
      free_pending(p, s);
    endif;
  case OpDone:
    assert pending[p][s].valid & pending[p][s].state = RecPassed
      "done message for a copy that did not pass";
    n := pending[p][s].seq;
    result.op.seq := n;
    if op.admitted & !pending[p][s].committed then
      commit(row, n);
    endif;
    if !op.admitted & pending[p][s].cut_through & !pending[p][s].committed then
      -- no stored copy admitted, so the record waits for a cut-through copy
      pending[p][s].state := RecCut;
      set_aside(p, s);
    else
      release_partners(p, s, n, op.admitted);
      free_pending(p, s);
    endif;
  case OpCut:
    -- the accepted record of the number in the copy's context, not yet
    -- committed, commits it at once
    n := op.seq;
    for r : rec_t do
      if pending[p][r].valid & pending[p][r].seq = n & !pending[p][r].junior &
         pending[p][r].state != RecLost & !pending[p][r].committed then
        commit(row, n);
        pending[p][r].committed := true;
        release_partners(p, r, n, true);
        if pending[p][r].state = RecCut then
          free_pending(p, r);
        endif;
      endif;
    endfor;
  case OpWaitEnd:
    assert pending[p][s].valid & pending[p][s].state = RecCut
      "end of a wait for a record that does not wait";
    n := pending[p][s].seq;
    result.op.seq := n;
    release_partners(p, s, n, false);
    free_pending(p, s);
  endswitch;
  result.row := row;
end;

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

function done_offered(p : path_t) : boolean;
begin
  return exists s : slot_t do writer[p][s].phase = WDone endexists;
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

-- A header waits while its slot's record is busy with anything but a wait
-- for a cut-through copy, because those outcomes come within a few cycles
-- and a frame takes longer. Headers of the two paths come in consecutive
-- cycles only where BackToBack is set.
function header_possible(p : path_t) : boolean;
begin
  return records_in_use() < MaxRecords & (BackToBack = 1 | !header_last) & wire[p].full & writer[p][next_slot[p]].phase = WIdle &
         (!pending[p][next_slot[p]].valid | pending[p][next_slot[p]].state = RecCut);
end;

-- A good cut-through copy of this number is still on its way to the
-- execute stage
function cut_coming(p : path_t; n : seq_t) : boolean;
begin
  for r : rec_t do
    if cut[p][r].valid & cut[p][r].seq = n then
      return true;
    endif;
  endfor;
  return (stage_b.valid & stage_b.path = p & cut_in(stage_b, n)) |
         (stage_c.valid & stage_c.path = p & cut_in(stage_c, n)) |
         (stage_d.valid & stage_d.path = p & cut_in(stage_d, n));
end;

-- The wait of a record for a cut-through copy can end once no such copy is
-- still coming, which stands for its 292 cycles from the last word
function wait_may_end(p : path_t; s : rec_t) : boolean;
begin
  return pending[p][s].valid & pending[p][s].state = RecCut &
         !cut_coming(p, pending[p][s].seq) &
         !wait_end_in(stage_b, p, s) & !wait_end_in(stage_c, p, s) &
         !wait_end_in(stage_d, p, s);
end;

-- One clock cycle. choice 0 idles the input, 1 takes a header from path
-- p, 2 grants the end message of path p and 3 its done message, 4 takes
-- the cut-through commit of slot r of path p and 5 ends the wait of that
-- slot's record. ct is the cut-through choice of a copy whose response
-- leaves this cycle.
ruleset p : path_t; choice : 0 .. 5; ct : boolean; r : rec_t do
  rule "cycle"
    (CutThrough = 1 | !ct) & (choice >= 4 | r = 0) &
    ((choice = 0 & !pipeline_empty()) |
     (choice = 1 & header_possible(p)) |
     (choice = 2 & end_allowed(p)) |
     (choice = 3 & done_offered(p)) |
     (choice = 4 & cut[p][r].valid) |
     (choice = 5 & wait_may_end(p, r)))
  ==>
  var result : result_t;
      row : row_t;
      op : op_t;
      s : slot_t;
      q : path_t;
      read_now : row_t;
      read_now_valid : boolean;
      cut_seq : seq_t;
  begin
    -- take the cut-through commit first, because the execute stage below
    -- can move its slot aside
    if choice = 4 then
      cut_seq := cut[p][r].seq;
      cut[p][r].valid := false;
      undefine cut[p][r].seq;
    endif;

    -- response or verdict of the operation in E
    if stage_e.op.valid then
      q := stage_e.op.path;
      switch stage_e.op.kind
      case OpHeader:
        s := stage_e.op.slot;
        assert writer[q][s].phase = WHeader "response not expected";
        if stage_e.accept | stage_e.park then
          writer[q][s].phase := WArriving;
          -- only an accepted copy may cut through, and its record learns
          -- that from the decision
          writer[q][s].cut_through := stage_e.accept & ct;
          pending[q][s].cut_through := stage_e.accept & ct;
        else
          assert delivered[stage_e.op.seq] | stage_e.busy | stage_e.rogue_ahead
            "a copy of an undelivered number was dropped";
          clear_writer(q, s);
          if end_slot[q] = s then
            next_end(q, s);
          endif;
        endif;
      case OpEnd:
        s := stage_e.op.slot;
        assert writer[q][s].phase = WVerdict "verdict not expected";
        assert stage_e.pass | !writer[q][s].good | !writer[q][s].admit |
               delivered[stage_e.op.seq]
          "a good copy of an undelivered number was discarded";
        if stage_e.pass then
          writer[q][s].phase := WPassed;
          undefine writer[q][s].good;
        else
          clear_writer(q, s);
        endif;
      else
      endswitch;
    endif;

    -- execute stage with the bypass from the three rows not yet in the RAM
    if stage_d.valid then
      if stage_e.op.valid then
        row := stage_e.row;
      elsif written1_valid then
        row := written1;
      elsif written2_valid then
        row := written2;
      else
        assert read_d_valid "execute without valid row data";
        row := read_d;
      endif;
      assert row = committed "execute stage sees a stale row";
      op := stage_d;
      execute(op, row, result);
      committed := result.row;
    else
      clear_result(result);
    endif;

    -- read stage: a read of the row being written is suppressed
    read_now_valid := stage_b.valid & !stage_e.op.valid;
    if read_now_valid then
      read_now := ram;
    else
      undefine read_now;
    endif;

    -- write stage
    if stage_e.op.valid then
      ram := stage_e.row;
    endif;

    -- advance
    written2 := written1;
    written2_valid := written1_valid;
    if stage_e.op.valid then
      written1 := stage_e.row;
      written1_valid := true;
    else
      undefine written1;
      written1_valid := false;
    endif;
    stage_e := result;
    stage_d := stage_c;
    read_d := read_c;
    read_d_valid := read_c_valid;
    stage_c := stage_b;
    read_c := read_now;
    read_c_valid := read_now_valid;

    -- issue
    clear_op(op);
    header_last := (choice = 1) & (BackToBack = 0);
    switch choice
    case 1:
      s := next_slot[p];
      next_slot[p] := (s + 1) % Slots;
      if isundefined(end_slot[p]) then
        end_slot[p] := s;
      endif;
      op.valid := true;
      op.kind := OpHeader;
      op.path := p;
      op.slot := s;
      op.seq := wire[p].seq;
      wire[p].full := false;
      undefine wire[p].seq;
      writer[p][s].phase := WHeader;
    case 2:
      s := end_slot[p];
      next_end(p, s);
      op.valid := true;
      op.kind := OpEnd;
      op.path := p;
      op.slot := s;
      op.good := writer[p][s].good;
      writer[p][s].phase := WVerdict;
    case 3:
      for r : slot_t do
        if writer[p][r].phase = WDone & !op.valid then
          op.valid := true;
          op.kind := OpDone;
          op.path := p;
          op.slot := r;
          op.admitted := writer[p][r].admit;
          clear_writer(p, r);
        endif;
      endfor;
    case 4:
      op.valid := true;
      op.kind := OpCut;
      op.path := p;
      op.slot := r;
      op.seq := cut_seq;
    case 5:
      op.valid := true;
      op.kind := OpWaitEnd;
      op.path := p;
      op.slot := r;
    endswitch;
    stage_b := op;
    if !written2_valid then
      undefine written2;
    endif;
    if !read_c_valid then
      undefine read_c;
    endif;
    if !read_d_valid then
      undefine read_d;
    endif;
    tidy();
  end;
endruleset;

-- Frame end on the path: good or bad, whether admission would take the
-- stored frame, and whether a cut-through copy leaves good. A frame that
-- cuts through has no stored copy to admit, and its cut-through copy can
-- leave good while the stored frame is truncated or refused.
ruleset p : path_t; s : slot_t; good : boolean; admit : boolean; cut_good : boolean do
  rule "frame ends"
    writer[p][s].phase = WArriving & (good | !admit) & (good | !cut_good) &
    (!writer[p][s].cut_through | !admit) & (writer[p][s].cut_through | !cut_good)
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
    tidy();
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

procedure shift_row(var row : row_t);
begin
  if !row.take_any then
    shift_down(row.recovery);
  endif;
end;

procedure shift_op(var op : op_t);
begin
  if op.valid & !isundefined(op.seq) then
    shift_down(op.seq);
  endif;
end;

function may_send() : boolean;
begin
  if !committed.take_any & distance(0, committed.recovery) >= LiveWindow then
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
      if cut[p][s].valid & distance(0, cut[p][s].seq) >= LiveWindow then
        return false;
      endif;
    endfor;
  endfor;
  if stage_e.op.valid & distance(0, stage_e.op.seq) >= LiveWindow then
    return false;
  endif;
  -- headers in the pipeline are at most MaxSkew behind
  for i : 0 .. 2 do
    if i = 0 & stage_b.valid & stage_b.kind = OpHeader &
       distance(0, stage_b.seq) > MaxSkew then
      return false;
    endif;
    if i = 1 & stage_c.valid & stage_c.kind = OpHeader &
       distance(0, stage_c.seq) > MaxSkew then
      return false;
    endif;
    if i = 2 & stage_d.valid & stage_d.kind = OpHeader &
       distance(0, stage_d.seq) > MaxSkew then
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
    endfor;
    shift_op(stage_b);
    shift_op(stage_c);
    shift_op(stage_d);
    shift_op(stage_e.op);
    shift_row(ram);
    shift_row(committed);
    if written1_valid then
      shift_row(written1);
    endif;
    if written2_valid then
      shift_row(written2);
    endif;
    if read_c_valid then
      shift_row(read_c);
    endif;
    if read_d_valid then
      shift_row(read_d);
    endif;
    if stage_e.op.valid then
      shift_row(stage_e.row);
    endif;
    keep_delivered := delivered[0];
    for n : 0 .. SeqSpace - 2 do
      delivered[n] := delivered[n + 1];
    endfor;
    delivered[SeqSpace - 1] := keep_delivered;
    tidy();
  end;
endruleset;

-- Reset timer, run only when nothing is in flight
rule "reset timer"
  !committed.take_any & all_idle()
==>
begin
  committed.take_any := true;
  undefine committed.recovery;
  undefine committed.history;
  ram := committed;
end;

startstate
begin
  ram.take_any := true;
  undefine ram.recovery;
  undefine ram.history;
  committed := ram;
  undefine written1;
  undefine written2;
  written1_valid := false;
  written2_valid := false;
  clear_op(stage_b);
  clear_op(stage_c);
  clear_op(stage_d);
  clear_result(stage_e);
  undefine read_c;
  read_c_valid := false;
  undefine read_d;
  read_d_valid := false;
  header_last := false;
  for p : path_t do
    next_slot[p] := 0;
    undefine end_slot[p];
    wire[p].full := false;
    undefine wire[p].seq;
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
