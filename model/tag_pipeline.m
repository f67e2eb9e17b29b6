-- =============================================================================
-- tag_pipeline.m : texel tag pipeline, cycle by cycle
-- =============================================================================

-- Two lookup stages: S1 compares against the tag flops with a bypass from S2,
-- S2 counts a hit or allocates the victim preselected in the cycle before.
const
  SLOTS      : 2;
  ADDRS      : 3;
  FIFO_SIZE  : 3;
  MAX_COUNT  : 3;
  -- The victim register skips the line that S2 hits in the same cycle.
  GUARD_HIT  : true;

type
  slot_t  : 0..SLOTS-1;
  addr_t  : 0..ADDRS-1;
  count_t : 0..MAX_COUNT;

  stage_t : record
    valid : boolean;
    addr  : addr_t;
    hit   : boolean;
    slot  : slot_t;
  end;

var
  tag       : array [slot_t] of addr_t;
  present   : array [slot_t] of boolean;
  filled    : array [slot_t] of boolean;
  pending   : array [slot_t] of boolean;
  count     : array [slot_t] of count_t;
  s1        : stage_t;
  s2        : stage_t;
  victim_ok : boolean;
  victim    : slot_t;
  fifo      : array [0..FIFO_SIZE-1] of slot_t;
  fifo_used : 0..FIFO_SIZE;
  fills     : array [0..SLOTS-1] of slot_t;
  fill_used : 0..SLOTS;

-- ---------------------------------------------------------------------------
-- One clock: new lookup (or bubble), head departure, fill completion
-- ---------------------------------------------------------------------------
ruleset new_valid : boolean; new_addr : addr_t; pop : boolean; fill : boolean do
  rule "clock"
    (new_valid | new_addr = 0) &
    (!pop | (fifo_used > 0 & filled[fifo[0]])) &
    (!fill | fill_used > 0)
  ==>
  var
    stall      : boolean;
    alloc      : boolean;
    alloc_slot : slot_t;
    s2_hit     : boolean;
    s2_slot    : slot_t;
    next_s2    : stage_t;
    pushes     : 0..2;
    next_ok    : boolean;
    next_slot  : slot_t;
    old_count  : array [slot_t] of count_t;
    old_pend   : array [slot_t] of boolean;
  begin
    for s : slot_t do
      old_count[s] := count[s];
      old_pend[s] := pending[s];
    endfor;

    -- S2: count a hit, or allocate the preselected victim
    stall := false;
    alloc := false;
    s2_hit := false;
    if s2.valid then
      if s2.hit then
        s2_hit := true;
        s2_slot := s2.slot;
      elsif victim_ok then
        alloc := true;
        alloc_slot := victim;
        s2_slot := victim;
      else
        stall := true;
      endif;
    endif;

    -- S1 compare on the tag flops, bypassed from S2's allocation
    if s1.valid & !stall then
      next_s2.valid := true;
      next_s2.addr := s1.addr;
      next_s2.hit := false;
      next_s2.slot := 0;
      for s : slot_t do
        if present[s] & tag[s] = s1.addr then
          next_s2.hit := true;
          next_s2.slot := s;
        endif;
      endfor;
      -- The line that S2 evicts this cycle no longer hits
      if alloc & next_s2.hit & next_s2.slot = alloc_slot then
        next_s2.hit := false;
        next_s2.slot := 0;
      endif;
      if alloc & s2.addr = s1.addr then
        next_s2.hit := true;
        next_s2.slot := alloc_slot;
      endif;
    endif;

    -- Victim for the next cycle, from the flops of this cycle
    next_ok := false;
    next_slot := 0;
    for s : slot_t do
      if !next_ok & old_count[s] = 0 & !old_pend[s] &
         !(alloc & alloc_slot = s) &
         !(GUARD_HIT & s2_hit & s2_slot = s) then
        next_ok := true;
        next_slot := s;
      endif;
    endfor;

    -- Head departure after its bank read
    if pop then
      assert count[fifo[0]] > 0 "count below zero";
      count[fifo[0]] := count[fifo[0]] - 1;
      for i : 0..FIFO_SIZE-2 do
        if i + 1 < fifo_used then
          fifo[i] := fifo[i+1];
        else
          undefine fifo[i];
        endif;
      endfor;
      undefine fifo[FIFO_SIZE-1];
      fifo_used := fifo_used - 1;
    endif;

    -- Fill completion, in request order
    if fill then
      pending[fills[0]] := false;
      filled[fills[0]] := true;
      for i : 0..SLOTS-2 do
        if i + 1 < fill_used then
          fills[i] := fills[i+1];
        else
          undefine fills[i];
        endif;
      endfor;
      undefine fills[SLOTS-1];
      fill_used := fill_used - 1;
    endif;

    -- S2 updates
    if s2_hit then
      assert present[s2_slot] & tag[s2_slot] = s2.addr "hit on a line that changed";
      assert count[s2_slot] < MAX_COUNT "count overflow";
      count[s2_slot] := count[s2_slot] + 1;
    endif;
    if alloc then
      assert count[alloc_slot] = 0 "line evicted with samples pending";
      assert !pending[alloc_slot] "line evicted with a fill in flight";
      tag[alloc_slot] := s2.addr;
      present[alloc_slot] := true;
      filled[alloc_slot] := false;
      pending[alloc_slot] := true;
      count[alloc_slot] := 1;
      fills[fill_used] := alloc_slot;
      fill_used := fill_used + 1;
    endif;
    if s2_hit | alloc then
      assert fifo_used < FIFO_SIZE "latency FIFO overflow";
      fifo[fifo_used] := s2_slot;
      fifo_used := fifo_used + 1;
    endif;

    -- Advance, holding S1 and S2 on a stall; a full FIFO counts as a stall
    if !stall then
      if s1.valid then
        s2 := next_s2;
      else
        s2.valid := false;
        undefine s2.addr;
        s2.hit := false;
        undefine s2.slot;
      endif;
      if new_valid & fifo_used + 1 < FIFO_SIZE then
        s1.valid := true;
        s1.addr := new_addr;
      else
        s1.valid := false;
        undefine s1.addr;
      endif;
    endif;
    victim_ok := next_ok;
    victim := next_slot;
  end;
endruleset;

startstate
begin
  for s : slot_t do
    tag[s] := 0;
    present[s] := false;
    filled[s] := false;
    pending[s] := false;
    count[s] := 0;
  endfor;
  s1.valid := false;
  undefine s1.addr;
  s1.hit := false;
  undefine s1.slot;
  s2 := s1;
  victim_ok := false;
  victim := 0;
  undefine fifo;
  fifo_used := 0;
  undefine fills;
  fill_used := 0;
end;

invariant "no two lines hold one address"
  forall s : slot_t do forall r : slot_t do
    (s != r & present[s] & present[r]) -> tag[s] != tag[r]
  endforall endforall;
