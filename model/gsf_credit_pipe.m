-- ============================================================================
-- gsf_credit_pipe.m
-- Credit RAM read-modify-write pipeline, cycle by cycle
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------

const
  VOQS      : 2;     -- credit RAM entries
  WORDS     : 4;     -- abstract word values, arithmetic modulo WORDS
  HISTORY   : 2;     -- history entries searched in S2

type
  voq_t   : 0 .. VOQS - 1;
  word_t  : 0 .. WORDS - 1;
  hist_t  : 0 .. HISTORY - 1;

  -- Flush overwrites the word, grant stands for every counting updater
  -- (grant, return, dequeue, cursor step, aging) and scrub writes the word
  -- back unchanged. Any op can issue in any cycle, so every outcome of the
  -- fixed priority is covered.
  op_t    : enum { OP_FLUSH, OP_GRANT, OP_SCRUB };

  stage_t : record
    valid  : boolean;
    index  : voq_t;
    op     : op_t;
    data   : word_t;     -- S1 read data, S2 and S3 new word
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
  history : array [hist_t] of entry_t;    -- S3 of the last cycles, 0 newest

-- ----------------------------------------------------------------------------
-- Word update per op
-- ----------------------------------------------------------------------------

function apply(op : op_t; w : word_t) : word_t;
begin
  switch op
    case OP_FLUSH: return 0;
    case OP_GRANT: return (w + 1) % WORDS;
    case OP_SCRUB: return w;
  endswitch;
end;

-- ----------------------------------------------------------------------------
-- S2 operand select
-- ----------------------------------------------------------------------------

-- S3 register first, then the history newest first, then the S1 read data.
function operand() : word_t;
begin
  if s3.valid & s3.index = s2.index then
    return s3.data;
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

-- Each rule is one clock edge. The op at S3 writes the RAM, the op that
-- presented its address in the last cycle captures read data into S1 (any
-- value when that address was written at the same edge), S2 computes, and
-- a new op (or a bubble) presents its address. The history holds what S3
-- held in the last cycles.
procedure clock(issue : boolean; op : op_t; index : voq_t; junk : word_t);
var
  next_s1 : stage_t;
  next_s3 : stage_t;
begin
  -- S0 to S1, read port
  next_s1 := s0;
  if s0.valid then
    if s3.valid & s3.index = s0.index then
      next_s1.data := junk;
    else
      next_s1.data := ram[s0.index];
    endif;
  endif;

  -- S2 modify
  next_s3 := s2;
  if s2.valid then
    next_s3.data := apply(s2.op, operand());
    assert next_s3.data = s2.expect "lost update in S2";
  endif;

  -- S3 write; the history shifts every cycle and takes S3, valid or not
  if s3.valid then
    ram[s3.index] := s3.data;
  endif;
  for h : hist_t do
    if h < HISTORY - 1 then
      history[HISTORY - 1 - h] := history[HISTORY - 2 - h];
    endif;
  endfor;
  history[0].valid := s3.valid;
  if s3.valid then
    history[0].index := s3.index;
    history[0].data  := s3.data;
  else
    undefine history[0].index;
    undefine history[0].data;
  endif;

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

ruleset op : op_t; index : voq_t; junk : word_t do
  rule "issue"
    (s3.valid & s0.valid & s3.index = s0.index) | junk = 0
  ==>
  begin
    clock(true, op, index, junk);
  end;
end;

ruleset junk : word_t do
  rule "bubble"
    (s3.valid & s0.valid & s3.index = s0.index) | junk = 0
  ==>
  begin
    clock(false, OP_SCRUB, 0, junk);
  end;
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------

ruleset first : word_t; second : word_t do
  startstate "reset"
  begin
    ram[0]    := first;
    ram[1]    := second;
    golden[0] := first;
    golden[1] := second;
    retire(s0);
    retire(s1);
    retire(s2);
    retire(s3);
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
     (s2.valid & s2.index = v) | (s3.valid & s3.index = v))
    | ram[v] = golden[v]
  endforall;

-- The newest copy of every word (S3 register or RAM) is the golden word
-- once the ops behind it have retired.
invariant "pipeline tail matches golden"
  forall v : voq_t do
    ((s0.valid & s0.index = v) | (s1.valid & s1.index = v) |
     (s2.valid & s2.index = v))
    | (s3.valid & s3.index = v & s3.data = golden[v])
    | (!(s3.valid & s3.index = v) & ram[v] = golden[v])
  endforall;
