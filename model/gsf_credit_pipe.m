-- ============================================================================
-- gsf_credit_pipe.m
-- Credit RAM read-modify-write pipeline, cycle by cycle
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------

const
  VOQS      : 2;     -- credit RAM entries
  COUNTS    : 2;     -- values of the count field, updated in S2
  DEMANDS    : 2;     -- values of the demand field, updated in S3
  HISTORY   : 2;     -- history entries searched in S2

type
  voq_t   : 0 .. VOQS - 1;
  count_t : 0 .. COUNTS - 1;
  demand_t : 0 .. DEMANDS - 1;
  junk_t  : 0 .. COUNTS * DEMANDS - 1;
  hist_t  : 0 .. HISTORY - 1;

  -- Flush clears the word. Grant stands for every updater that needs the
  -- whole word in S2 (grant, return, freeze, done, cursor step, scan): it
  -- counts from both fields in S2 and covers from both in S3. Dequeue
  -- counts in S2 only and never waits. Any op can issue in any cycle that
  -- the hold rule allows, so every outcome of the fixed priority is covered.
  op_t    : enum { OP_FLUSH, OP_GRANT, OP_DEQ };

  word_t  : record
    count  : count_t;
    demand : demand_t;
  end;

  stage_t : record
    valid  : boolean;
    index  : voq_t;
    op     : op_t;
    data   : word_t;     -- S1 read data, S3 word after S2, S4 final word
    expect : word_t;     -- golden word after this op
  end;

  entry_t : record
    valid  : boolean;
    index  : voq_t;
    data   : word_t;
  end;

var
  ram     : array [voq_t] of word_t;
  golden  : array [voq_t] of word_t;
  s0      : stage_t;     -- read address presented this cycle
  s1      : stage_t;
  s2      : stage_t;
  s3      : stage_t;
  s4      : stage_t;
  history : array [hist_t] of entry_t;    -- S4 of the last cycles, 0 newest

-- ----------------------------------------------------------------------------
-- Word update per op, split as in the RTL
-- ----------------------------------------------------------------------------

function count_step(op : op_t; w : word_t) : count_t;
begin
  switch op
    case OP_FLUSH: return 0;
    case OP_GRANT: return (w.count + w.demand + 1) % COUNTS;
    case OP_DEQ:   return (w.count + 1) % COUNTS;
  endswitch;
end;

-- Takes the word after its S2 step
function demand_step(op : op_t; w : word_t) : demand_t;
begin
  switch op
    case OP_FLUSH: return 0;
    case OP_GRANT: return (w.demand + w.count) % DEMANDS;
    case OP_DEQ:   return w.demand;
  endswitch;
end;

function apply(op : op_t; w : word_t) : word_t;
var
  r : word_t;
begin
  r.count := count_step(op, w);
  r.demand := w.demand;
  r.demand := demand_step(op, r);
  return r;
end;

-- ----------------------------------------------------------------------------
-- S2 operand select
-- ----------------------------------------------------------------------------

-- S3 register first, then S4, then the history newest first, then the S1
-- read data. The S3 copy has not been covered yet.
function operand() : word_t;
begin
  if s3.valid & s3.index = s2.index then
    return s3.data;
  endif;
  if s4.valid & s4.index = s2.index then
    return s4.data;
  endif;
  for h : hist_t do
    if history[h].valid & history[h].index = s2.index then
      return history[h].data;
    endif;
  endfor;
  return s2.data;
end;

procedure retire(var s : stage_t);
begin
  s.valid := false;
  undefine s.index;
  undefine s.op;
  undefine s.data;
  undefine s.expect;
end;

-- ----------------------------------------------------------------------------
-- One clock cycle
-- ----------------------------------------------------------------------------

-- Each rule is one clock edge. The op at S4 writes the RAM, the op that
-- presented its address in the last cycle captures read data into S1 (any
-- value when that address was written at the same edge), S2 counts, S3
-- covers, and a new op (or a bubble) presents its address. The history
-- holds what S4 held in the last cycles.
procedure clock(issue : boolean; op : op_t; index : voq_t; junk : junk_t);
var
  next_s1 : stage_t;
  next_s3 : stage_t;
  next_s4 : stage_t;
  w       : word_t;
begin
  -- S0 to S1, read port
  next_s1 := s0;
  if s0.valid then
    if s4.valid & s4.index = s0.index then
      next_s1.data.count := junk % COUNTS;
      next_s1.data.demand := junk / COUNTS;
    else
      next_s1.data := ram[s0.index];
    endif;
  endif;

  -- S2 count step
  next_s3 := s2;
  if s2.valid then
    assert s2.op = OP_DEQ | !(s3.valid & s3.index = s2.index)
      "op other than a dequeue meets its VOQ in S3";
    w := operand();
    next_s3.data.count := count_step(s2.op, w);
    next_s3.data.demand := w.demand;
    assert next_s3.data.count = s2.expect.count "lost count update in S2";
  endif;

  -- S3 cover step; a dequeue behind an op on its VOQ takes the demand field
  -- of that op's finished word
  next_s4 := s3;
  if s3.valid then
    w := s3.data;
    if s3.op = OP_DEQ & s4.valid & s4.index = s3.index then
      w.demand := s4.data.demand;
    endif;
    next_s4.data.count := w.count;
    next_s4.data.demand := demand_step(s3.op, w);
    assert next_s4.data.count = s3.expect.count &
           next_s4.data.demand = s3.expect.demand "lost update in S3";
  endif;

  -- S4 write; the history shifts every cycle and takes S4, valid or not
  if s4.valid then
    ram[s4.index] := s4.data;
  endif;
  for h : hist_t do
    if h < HISTORY - 1 then
      history[HISTORY - 1 - h] := history[HISTORY - 2 - h];
    endif;
  endfor;
  history[0].valid := s4.valid;
  if s4.valid then
    history[0].index := s4.index;
    history[0].data  := s4.data;
  else
    undefine history[0].index;
    undefine history[0].data;
  endif;

  s4 := next_s4;
  s3 := next_s3;
  s2 := s1;
  s1 := next_s1;

  -- S0 issue, golden word updated here
  if issue then
    golden[index] := apply(op, golden[index]);
    s0.valid  := true;
    s0.index  := index;
    s0.op     := op;
    s0.expect := golden[index];
    undefine s0.data;
  else
    retire(s0);
  endif;
end;

-- ----------------------------------------------------------------------------
-- Rules
-- ----------------------------------------------------------------------------

-- An op other than a dequeue is held while the op just ahead, now in S0,
-- is on the same VOQ. A junk value matters only when S4 writes the word
-- that S0 reads.
ruleset op : op_t; index : voq_t; junk : junk_t do
  rule "issue"
    (op = OP_DEQ | !(s0.valid & s0.index = index)) &
    ((s4.valid & s0.valid & s4.index = s0.index) | junk = 0)
  ==>
  begin
    clock(true, op, index, junk);
  end;
end;

ruleset junk : junk_t do
  rule "bubble"
    (s4.valid & s0.valid & s4.index = s0.index) | junk = 0
  ==>
  begin
    clock(false, OP_DEQ, 0, junk);
  end;
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------

ruleset first : junk_t; second : junk_t do
  startstate "reset"
  begin
    ram[0].count := first % COUNTS;
    ram[0].demand := first / COUNTS;
    ram[1].count := second % COUNTS;
    ram[1].demand := second / COUNTS;
    golden[0] := ram[0];
    golden[1] := ram[1];
    retire(s0);
    retire(s1);
    retire(s2);
    retire(s3);
    retire(s4);
    for h : hist_t do
      history[h].valid := false;
      undefine history[h].index;
      undefine history[h].data;
    endfor;
  end;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

-- A word with no op in flight holds its golden value.
invariant "idle word matches golden"
  forall v : voq_t do
    ((s0.valid & s0.index = v) | (s1.valid & s1.index = v) |
     (s2.valid & s2.index = v) | (s3.valid & s3.index = v) |
     (s4.valid & s4.index = v))
    | (ram[v].count = golden[v].count & ram[v].demand = golden[v].demand)
  endforall;

-- The newest copy of every word (S4 register or RAM) is the golden word
-- once the ops behind it have retired.
invariant "pipeline tail matches golden"
  forall v : voq_t do
    ((s0.valid & s0.index = v) | (s1.valid & s1.index = v) |
     (s2.valid & s2.index = v) | (s3.valid & s3.index = v))
    | (s4.valid & s4.index = v & s4.data.count = golden[v].count &
       s4.data.demand = golden[v].demand)
    | (!(s4.valid & s4.index = v) & ram[v].count = golden[v].count &
       ram[v].demand = golden[v].demand)
  endforall;
