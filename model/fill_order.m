-- =============================================================================
-- fill_order.m : texel fill ordering, pending counts and release
-- =============================================================================

-- Sizes at which requests collide
const
  SLOTS     : 2;   -- cache lines of one lane
  ADDRS     : 3;   -- distinct texel lines
  FIFO_SIZE : 3;   -- latency FIFO entries
  REQ_SIZE  : 2;   -- miss requests queued for the bus
  BEATS     : 2;   -- beats per line
  SEQ_MOD   : 8;   -- range of the fill sequence numbers
  MAX_COUNT : 3;

type
  slot_t  : 0..SLOTS-1;
  addr_t  : 0..ADDRS-1;
  seq_t   : 0..SEQ_MOD-1;
  count_t : 0..MAX_COUNT;
  beat_t  : 0..BEATS;

  line_t : record
    tag     : addr_t;
    present : boolean;   -- tag valid
    filled  : boolean;   -- data written by the last fill
    pending : boolean;   -- fill in flight
    failed  : boolean;   -- last fill returned an error
    count   : count_t;
    seq     : seq_t;     -- sequence number of the newest fill
  end;

  sample_t : record
    slot : slot_t;
    addr : addr_t;
    need : seq_t;
  end;

  req_t : record
    slot : slot_t;
    addr : addr_t;
    seq  : seq_t;
  end;

var
  line      : array [slot_t] of line_t;
  fifo      : array [0..FIFO_SIZE-1] of sample_t;
  fifo_used : 0..FIFO_SIZE;
  reqs      : array [0..REQ_SIZE-1] of req_t;
  req_used  : 0..REQ_SIZE;
  bus_busy  : boolean;   -- one burst in flight on this lane's ID
  bus       : req_t;
  bus_beats : beat_t;
  bus_error : boolean;
  issued    : seq_t;     -- newest sequence number handed out
  released  : seq_t;     -- newest sequence number released

-- released has reached need, given fewer than SEQ_MOD / 2 fills between them
function reached(need : seq_t) : boolean;
begin
  return ((released + SEQ_MOD - need) % SEQ_MOD) < SEQ_MOD / 2;
end;

function outstanding() : 0..SEQ_MOD;
begin
  return (issued + SEQ_MOD - released) % SEQ_MOD;
end;

function queued(s : slot_t) : count_t;
var n : count_t;
begin
  n := 0;
  for i : 0..FIFO_SIZE-1 do
    if i < fifo_used then
      if fifo[i].slot = s then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

procedure push_sample(s : slot_t; a : addr_t; n : seq_t);
begin
  fifo[fifo_used].slot := s;
  fifo[fifo_used].addr := a;
  fifo[fifo_used].need := n;
  fifo_used := fifo_used + 1;
end;

-- ---------------------------------------------------------------------------
-- Lookup: hit, or miss with a victim of count zero and no fill in flight
-- ---------------------------------------------------------------------------
ruleset a : addr_t do
  rule "lookup hit"
    fifo_used < FIFO_SIZE &
    exists s : slot_t do line[s].present & line[s].tag = a & !line[s].failed endexists
  ==>
  begin
    for s : slot_t do
      if line[s].present & line[s].tag = a & !line[s].failed then
        assert line[s].count < MAX_COUNT "count overflow";
        line[s].count := line[s].count + 1;
        -- A line whose fill was released long ago would carry a sequence
        -- number that the release count can lap, so it waits for nothing.
        if line[s].pending then
          push_sample(s, a, line[s].seq);
        else
          push_sample(s, a, released);
        endif;
      endif;
    endfor;
  end;

  ruleset v : slot_t do
    rule "lookup miss"
      fifo_used < FIFO_SIZE & req_used < REQ_SIZE &
      outstanding() < SEQ_MOD / 2 - 1 &
      !(exists s : slot_t do line[s].present & line[s].tag = a & !line[s].failed endexists) &
      line[v].count = 0 & !line[v].pending
    ==>
    begin
      issued := (issued + 1) % SEQ_MOD;
      line[v].tag := a;
      line[v].present := true;
      line[v].filled := false;
      line[v].pending := true;
      line[v].failed := false;
      line[v].count := 1;
      line[v].seq := issued;
      reqs[req_used].slot := v;
      reqs[req_used].addr := a;
      reqs[req_used].seq := issued;
      req_used := req_used + 1;
      push_sample(v, a, issued);
    end;
  endruleset;
endruleset;

-- ---------------------------------------------------------------------------
-- Bus: one ID returns its reads in order, beats of one read in order
-- ---------------------------------------------------------------------------
rule "issue read"
  req_used > 0 & !bus_busy
==>
begin
  bus := reqs[0];
  bus_busy := true;
  bus_beats := 0;
  bus_error := false;
  for i : 0..REQ_SIZE-2 do
    reqs[i] := reqs[i+1];
  endfor;
  undefine reqs[REQ_SIZE-1];
  req_used := req_used - 1;
end;

ruleset error_beat : boolean do
  rule "fill beat"
    bus_busy
  ==>
  begin
    assert line[bus.slot].pending & line[bus.slot].tag = bus.addr "fill lands on a reused line";
    bus_error := bus_error | error_beat;
    bus_beats := bus_beats + 1;
    if bus_beats = BEATS then
      -- release on the last beat, in request order
      assert bus.seq = (released + 1) % SEQ_MOD "release out of order";
      released := bus.seq;
      line[bus.slot].pending := false;
      line[bus.slot].filled := true;
      line[bus.slot].failed := bus_error;
      bus_busy := false;
      undefine bus;
      bus_beats := 0;
      bus_error := false;
    endif;
  end;
endruleset;

-- ---------------------------------------------------------------------------
-- Latency FIFO head: leaves once its fill is released, then frees its count
-- ---------------------------------------------------------------------------
rule "head leaves"
  fifo_used > 0 & reached(fifo[0].need)
==>
begin
  assert line[fifo[0].slot].present & line[fifo[0].slot].tag = fifo[0].addr "sample reads an evicted line";
  assert line[fifo[0].slot].filled "sample reads before its fill";
  assert line[fifo[0].slot].count > 0 "count below zero";
  line[fifo[0].slot].count := line[fifo[0].slot].count - 1;
  for i : 0..FIFO_SIZE-2 do
    fifo[i] := fifo[i+1];
  endfor;
  undefine fifo[FIFO_SIZE-1];
  fifo_used := fifo_used - 1;
end;

startstate
begin
  for s : slot_t do
    line[s].tag := 0;
    line[s].present := false;
    line[s].filled := false;
    line[s].pending := false;
    line[s].failed := false;
    line[s].count := 0;
    line[s].seq := 0;
  endfor;
  undefine fifo;
  fifo_used := 0;
  undefine reqs;
  req_used := 0;
  bus_busy := false;
  undefine bus;
  bus_beats := 0;
  bus_error := false;
  issued := 0;
  released := 0;
end;

invariant "count matches the samples in the FIFO"
  forall s : slot_t do
    line[s].count = queued(s)
  endforall;

invariant "a pending line has its request queued or on the bus"
  forall s : slot_t do
    line[s].pending ->
      ((bus_busy & bus.slot = s) |
       exists i : 0..REQ_SIZE-1 do i < req_used & reqs[i].slot = s endexists)
  endforall;
