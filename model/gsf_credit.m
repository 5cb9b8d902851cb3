-- ============================================================================
-- gsf_credit.m
-- End-to-end credits with resync, two sources and one egress
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------

const
  SOURCES   : 2;
  SLOTS     : 3;     -- egress data slots
  CAP       : 2;     -- new cells a request may ask beyond granted
  UNIT      : 2;     -- cells per credit
  WINDOW    : 2;     -- resequencing window entries
  PACKETS   : 2;     -- packets a VOQ holds
  OFFER0    : 2;     -- packets source 0 offers, and again after its reset
  OFFER1    : 1;     -- packets source 1 offers, at most OFFER0
  MAXLEN    : 2;     -- cells per packet
  MAXCOUNT  : 4;     -- cumulative counts within an epoch
  EPOCHS    : 3;     -- epoch 0 means none, so relations run in 1 and 2
  CHANNEL   : 2;     -- entries one control channel holds
  FAULTS    : 1;     -- link failures plus resets in one run
  FLUSHES   : 1;
  LINKFAIL  : 1;     -- fault kinds enabled, 0 or 1
  SRCRESET  : 1;
  EGRRESET  : 1;

  -- A reset source offers its packets again, so its sequences run on.
  MAXSEQ    : (1 + SRCRESET) * OFFER0 * MAXLEN;

type
  source_t  : 0 .. SOURCES - 1;
  count_t   : 0 .. MAXCOUNT;
  seq_t     : 0 .. MAXSEQ;
  cell_t    : 0 .. MAXSEQ - 1;
  len_t     : 0 .. MAXLEN;
  slot_t    : 0 .. SLOTS;
  epoch_t   : 0 .. EPOCHS - 1;
  entry_t   : 0 .. CHANNEL - 1;

  kind_t    : enum { REQUEST, GRANT, RETURN_CELLS, FREEZE, STATE, DONE, ASK };

  message_t : record
    valid   : boolean;
    kind    : kind_t;
    epoch   : epoch_t;
    known   : boolean;     -- STATE from a source that kept its state
    value   : count_t;
    seq     : seq_t;
    cells   : count_t;     -- STATE: demand not yet used
    inside  : boolean;     -- STATE: source is inside a packet
  end;

  channel_t : array [entry_t] of message_t;

  -- Source VOQ toward the egress
  voq_t : record
    packet  : array [0 .. PACKETS - 1] of len_t;    -- queued packets, head first
    sent    : len_t;       -- cells of the head packet already sent
    offered : 0 .. OFFER0;
    demand  : count_t;
    granted : count_t;
    used    : count_t;
    given   : count_t;     -- cells given up by aging and flush
    nextseq : seq_t;
    epoch   : epoch_t;
    known   : boolean;     -- false after a reset until DONE
    frozen  : boolean;
    answer  : epoch_t;     -- epoch of the FREEZE being answered
  end;

  resync_t : enum { IDLE, FREEZING, DRAINING };

  -- Egress state per flow
  flow_t : record
    demand    : count_t;
    reserved  : count_t;
    granted   : count_t;
    accounted : count_t;   -- arrived, declared lost or returned
    returned  : count_t;
    expected  : seq_t;     -- next sequence to release
    present   : array [cell_t] of boolean;
    chain     : len_t;     -- cells of the open packet in reassembly
    broken    : boolean;   -- open packet lost a cell
    epoch     : epoch_t;
    resync    : resync_t;
    trigger   : boolean;   -- resync wanted
    mark      : seq_t;
    cells     : count_t;   -- source demand not yet used, from STATE
    inside    : boolean;   -- source inside a packet, from STATE
    blind     : boolean;   -- egress reset, cells dropped until DONE
    known     : boolean;   -- source kept its state
  end;

var
  voq        : array [source_t] of voq_t;
  flow       : array [source_t] of flow_t;
  to_egress  : array [source_t] of channel_t;
  to_source  : array [source_t] of channel_t;
  flight     : array [source_t] of array [cell_t] of boolean;
  last       : array [source_t] of array [cell_t] of boolean;
  free       : slot_t;
  unreserved : 0 .. SLOTS;
  output     : slot_t;     -- cells of complete packets waiting for output
  turn       : source_t;   -- next reservation
  faults     : 0 .. FAULTS;
  flushes    : 0 .. FLUSHES;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function max(a : count_t; b : count_t) : count_t;
begin
  if a > b then return a; else return b; endif;
end;

-- The epoch after e. Epoch 0 means none and is skipped, so a FREEZE
-- with epoch 0 from a reset egress never matches a running relation.
function advance(e : epoch_t) : epoch_t;
begin
  if e = EPOCHS - 1 then return 1; else return e + 1; endif;
end;

function held(s : source_t) : 0 .. SLOTS;
var
  n : 0 .. SLOTS;
begin
  n := 0;
  for c : cell_t do
    if flow[s].present[c] then n := n + 1; endif;
  endfor;
  return n;
end;

function in_flight(s : source_t) : 0 .. MAXSEQ;
var
  n : 0 .. MAXSEQ;
begin
  n := 0;
  for c : cell_t do
    if flight[s][c] then n := n + 1; endif;
  endfor;
  return n;
end;

-- Cells reserved and not accounted, summed over flows
function outstanding() : 0 .. SOURCES * MAXCOUNT;
var
  n : 0 .. SOURCES * MAXCOUNT;
begin
  n := 0;
  for s : source_t do
    if flow[s].reserved > flow[s].accounted then
      n := n + flow[s].reserved - flow[s].accounted;
    endif;
  endfor;
  return n;
end;

procedure drop(var m : message_t);
begin
  m.valid := false;
  undefine m.kind;
  undefine m.epoch;
  undefine m.known;
  undefine m.value;
  undefine m.seq;
  undefine m.cells;
  undefine m.inside;
end;

-- Sort key of an entry. Entries are kept sorted because their order in a
-- channel means nothing, which cuts the state count.
function key(m : message_t) : 0 .. 100000;
var
  k : 0 .. 100000;
begin
  if !m.valid then return 100000; endif;
  switch m.kind
    case REQUEST:      k := 0;
    case GRANT:        k := 1;
    case RETURN_CELLS: k := 2;
    case FREEZE:       k := 3;
    case STATE:        k := 4;
    case DONE:         k := 5;
    case ASK:          k := 6;
  endswitch;
  k := k * EPOCHS + m.epoch;
  k := k * 2;
  if m.known then k := k + 1; endif;
  k := k * (MAXCOUNT + 1) + m.value;
  k := k * (MAXSEQ + 1) + m.seq;
  k := k * (MAXCOUNT + 1) + m.cells;
  return k;
end;

procedure sort(var ch : channel_t);
var
  t : message_t;
begin
  for i : entry_t do
    for j : entry_t do
      if i < j & key(ch[j]) < key(ch[i]) then
        t := ch[i];
        ch[i] := ch[j];
        ch[j] := t;
      endif;
    endfor;
  endfor;
end;

procedure post(var ch : channel_t; kind : kind_t; epoch : epoch_t;
               known : boolean; value : count_t; seq : seq_t;
               cells : count_t);
var
  done : boolean;
begin
  -- A full channel drops the entry, like a lost control cell.
  done := false;
  for e : entry_t do
    if !done & !ch[e].valid then
      ch[e].valid := true;
      ch[e].kind  := kind;
      ch[e].epoch := epoch;
      ch[e].known := known;
      ch[e].value := value;
      ch[e].seq   := seq;
      ch[e].cells := cells;
      ch[e].inside := false;
      done := true;
    endif;
  endfor;
  sort(ch);
end;

procedure send(var ch : channel_t; kind : kind_t; epoch : epoch_t;
               known : boolean; value : count_t; seq : seq_t);
begin
  post(ch, kind, epoch, known, value, seq, 0);
end;

-- A timer resends only into a channel that holds no entry of that kind.
-- Its period is longer than a round trip, so the earlier copy has been
-- delivered or lost by then.
function holds(ch : channel_t; kind : kind_t) : boolean;
begin
  return exists e : entry_t do ch[e].valid & ch[e].kind = kind endexists;
end;

-- End of the furthest whole packet within CAP beyond granted
function wanted(s : source_t) : count_t;
var
  reach : count_t;
  edge  : 0 .. PACKETS * MAXLEN;
begin
  reach := voq[s].demand;
  edge  := 0;
  for p := 0 to PACKETS - 1 do
    if voq[s].packet[p] > 0 then
      edge := edge + voq[s].packet[p];
      if p = 0 then edge := edge - voq[s].sent; endif;
      if voq[s].used + edge <= voq[s].granted + CAP
         & voq[s].used + edge > reach then
        reach := voq[s].used + edge;
      endif;
    endif;
  endfor;
  return reach;
end;

-- Cells are lost only with a link failure, which always starts a resync,
-- so the next sequence in a request (a loss hint at the egress) is left out.
procedure request(s : source_t);
begin
  send(to_egress[s], REQUEST, voq[s].epoch, true, voq[s].demand, 0);
end;

procedure grant(s : source_t);
begin
  send(to_source[s], GRANT, flow[s].epoch, true, flow[s].granted, 0);
end;

-- Accounting moved past reserved or granted counts after a return
procedure settle(s : source_t);
begin
  flow[s].demand   := max(flow[s].demand, flow[s].accounted);
  flow[s].reserved := max(flow[s].reserved, flow[s].accounted);
  flow[s].granted  := max(flow[s].granted, flow[s].accounted);
end;

procedure pop(s : source_t);
begin
  voq[s].packet[0] := voq[s].packet[1];
  voq[s].packet[1] := 0;
  voq[s].sent      := 0;
end;

procedure clear_voq(s : source_t);
begin
  for p := 0 to PACKETS - 1 do voq[s].packet[p] := 0; endfor;
  voq[s].sent := 0;
end;

procedure clear_flow(s : source_t);
begin
  flow[s].demand    := 0;
  flow[s].reserved  := 0;
  flow[s].granted   := 0;
  flow[s].accounted := 0;
  flow[s].returned  := 0;
end;

-- Release of the cell at the window head into reassembly
procedure release(s : source_t);
begin
  flow[s].present[flow[s].expected] := false;
  flow[s].chain := flow[s].chain + 1;
  if last[s][flow[s].expected] then
    if flow[s].broken then
      free       := free + flow[s].chain;
      unreserved := unreserved + flow[s].chain;
    else
      output := output + flow[s].chain;
    endif;
    flow[s].chain  := 0;
    flow[s].broken := false;
  endif;
  flow[s].expected := flow[s].expected + 1;
end;

-- Epoch of the DONE that ends the resync the source answered. A reset
-- egress freezes with epoch 0 and takes one past the epoch reported in
-- STATE, or epoch 1 when the source reported none.
function closing(s : source_t) : epoch_t;
begin
  if voq[s].answer != 0 then
    return voq[s].answer;
  elsif voq[s].known then
    return advance(voq[s].epoch);
  else
    return 1;
  endif;
end;

-- STATE names the FREEZE it answers and carries the last epoch held in
-- its value field. A reset source reports neither that epoch nor a sequence.
procedure report(s : source_t);
begin
  if voq[s].known then
    post(to_egress[s], STATE, voq[s].answer, true, voq[s].epoch,
         voq[s].nextseq, voq[s].demand - voq[s].used);
    for e : entry_t do
      if to_egress[s][e].valid & to_egress[s][e].kind = STATE then
        to_egress[s][e].inside := voq[s].sent > 0;
      endif;
    endfor;
  else
    send(to_egress[s], STATE, voq[s].answer, false, 0, 0);
  endif;
end;

-- ----------------------------------------------------------------------------
-- Source rules
-- ----------------------------------------------------------------------------

ruleset s : source_t; length : 1 .. MAXLEN do
  rule "enqueue packet"
    voq[s].offered < (s = 0 ? OFFER0 : OFFER1)
    & voq[s].packet[PACKETS - 1] = 0
  ==>
  begin
    if voq[s].packet[0] = 0 then
      voq[s].packet[0] := length;
    else
      voq[s].packet[1] := length;
    endif;
    voq[s].offered := voq[s].offered + 1;
  end;
end;

ruleset s : source_t do
  rule "demand moves"
    voq[s].known & !voq[s].frozen & wanted(s) > voq[s].demand
  ==>
  begin
    voq[s].demand := wanted(s);
    request(s);
  end;

  rule "request timer"
    voq[s].known & !voq[s].frozen & voq[s].demand > voq[s].granted
    & !holds(to_egress[s], REQUEST)
  ==>
  begin
    -- The return goes with the request. A lost return otherwise leaves the
    -- flushed cells inside the demand, and the reservation may never fit.
    if voq[s].given > 0 then
      send(to_egress[s], RETURN_CELLS, voq[s].epoch, true, voq[s].given,
           voq[s].used);
    endif;
    request(s);
  end;

  rule "send cell"
    voq[s].known & !voq[s].frozen & voq[s].granted > voq[s].used
    & voq[s].packet[0] > 0
  ==>
  var
    seq : seq_t;
  begin
    seq := voq[s].nextseq;
    assert seq < MAXSEQ "sequence range";
    assert !flight[s][seq] "cell sent twice";
    flight[s][seq] := true;
    last[s][seq]   := voq[s].sent + 1 = voq[s].packet[0];
    voq[s].nextseq := seq + 1;
    voq[s].used    := voq[s].used + 1;
    voq[s].sent    := voq[s].sent + 1;
    if voq[s].sent = voq[s].packet[0] then pop(s); endif;
  end;

  rule "aging"
    voq[s].known & !voq[s].frozen & voq[s].granted > voq[s].used
    & voq[s].packet[0] = 0
  ==>
  begin
    voq[s].given := voq[s].given + voq[s].granted - voq[s].used;
    voq[s].used  := voq[s].granted;
    send(to_egress[s], RETURN_CELLS, voq[s].epoch, true, voq[s].given,
         voq[s].used);
  end;

  rule "ask timer"
    !voq[s].known & !voq[s].frozen & !holds(to_egress[s], ASK)
  ==>
  begin
    send(to_egress[s], ASK, 0, false, 0, 0);
  end;

  -- Flush gives up every cell within the demand, counts it as used and
  -- raises granted to the same point so a late grant is ignored. It waits
  -- for a packet boundary because the egress can't close a packet whose
  -- last cell was flushed.
  rule "flush"
    voq[s].known & !voq[s].frozen & flushes < FLUSHES & voq[s].packet[0] > 0
    & voq[s].sent = 0
  ==>
  begin
    flushes := flushes + 1;
    clear_voq(s);
    if voq[s].demand > voq[s].used then
      voq[s].given   := voq[s].given + voq[s].demand - voq[s].used;
      voq[s].used    := voq[s].demand;
      voq[s].granted := voq[s].demand;
      send(to_egress[s], RETURN_CELLS, voq[s].epoch, true, voq[s].given,
         voq[s].used);
    endif;
  end;

  rule "state timer"
    voq[s].frozen & !holds(to_egress[s], STATE)
  ==>
  begin
    report(s);
  end;
end;

-- ----------------------------------------------------------------------------
-- Source receive
-- ----------------------------------------------------------------------------

ruleset s : source_t; e : entry_t do
  rule "source receive"
    to_source[s][e].valid
  ==>
  var
    m : message_t;
  begin
    m := to_source[s][e];
    drop(to_source[s][e]);
    sort(to_source[s]);
    switch m.kind
      case GRANT:
        if voq[s].known & !voq[s].frozen & m.epoch = voq[s].epoch then
          -- A grant at or below granted is answered with the current
          -- return and request, because the egress resends grants only
          -- while cells it granted are unaccounted.
          if m.value > voq[s].granted then
            assert m.value <= voq[s].demand "grant beyond demand";
            voq[s].granted := m.value;
          else
            if voq[s].given > 0 then
              send(to_egress[s], RETURN_CELLS, voq[s].epoch, true,
                   voq[s].given, voq[s].used);
            endif;
            request(s);
          endif;
        endif;

      case FREEZE:
        -- A repeated FREEZE of a resync that has already finished carries
        -- the epoch the source now runs in and is ignored.
        if !(voq[s].known & !voq[s].frozen & m.epoch = voq[s].epoch) then
          if !voq[s].frozen then
            voq[s].frozen  := true;
            voq[s].granted := voq[s].used;
          endif;
          voq[s].answer := m.epoch;
          report(s);
        endif;

      case DONE:
        -- A DONE of another resync, or repeated after this one finished,
        -- is stale and ignored.
        if voq[s].frozen & m.epoch = closing(s) then
          voq[s].frozen  := false;
          voq[s].known   := true;
          voq[s].epoch   := m.epoch;
          voq[s].nextseq := m.seq;
          voq[s].demand  := 0;
          voq[s].granted := 0;
          voq[s].used    := 0;
          voq[s].given   := 0;
          -- fresh demand taken in the same step, ahead of any grant
          voq[s].demand  := wanted(s);
          if voq[s].demand > 0 then request(s); endif;
        endif;

      else
        error "unexpected entry at source";
    endswitch;
  end;
end;

-- ----------------------------------------------------------------------------
-- Egress receive
-- ----------------------------------------------------------------------------

ruleset s : source_t; e : entry_t do
  rule "egress receive"
    to_egress[s][e].valid
  ==>
  var
    m      : message_t;
    more   : count_t;
    before : count_t;
  begin
    m := to_egress[s][e];
    drop(to_egress[s][e]);
    sort(to_egress[s]);
    switch m.kind
      case REQUEST:
        -- stale epoch or resync in progress: ignored
        if flow[s].resync = IDLE & !flow[s].blind & m.epoch = flow[s].epoch then
          flow[s].demand := max(flow[s].demand, m.value);
        endif;

      case RETURN_CELLS:
        if flow[s].resync = IDLE & !flow[s].blind & m.epoch = flow[s].epoch
           & m.value > flow[s].returned then
          -- The used count (seq field) marks the point the source has
          -- reached. Cells below it that are still in flight stay reserved,
          -- so reserved is raised to it and only the drop in reserved and
          -- not accounted cells goes back to free space.
          before := flow[s].reserved - flow[s].accounted;
          more   := m.value - flow[s].returned;
          flow[s].returned  := m.value;
          flow[s].accounted := flow[s].accounted + more;
          flow[s].demand    := max(flow[s].demand, m.seq);
          flow[s].reserved  := max(flow[s].reserved, m.seq);
          flow[s].granted   := max(flow[s].granted, m.seq);
          settle(s);
          assert flow[s].reserved - flow[s].accounted <= before
            "return raised the reservation";
          unreserved := unreserved + before
                        - (flow[s].reserved - flow[s].accounted);
          settle(s);
        endif;

      case STATE:
        if flow[s].resync = FREEZING & m.epoch = flow[s].epoch then
          if flow[s].blind then
            if m.known then
              flow[s].epoch    := advance(m.value);
              flow[s].expected := m.seq;
            else
              flow[s].epoch    := 1;
            endif;
            flow[s].mark := flow[s].expected;
          elsif m.known then
            flow[s].mark := m.seq;
          else
            flow[s].mark := flow[s].expected + flow[s].granted
                            - flow[s].accounted;
          endif;
          flow[s].known  := m.known;
          flow[s].cells  := m.cells;
          flow[s].inside := m.inside;
          flow[s].resync := DRAINING;
        elsif flow[s].resync = IDLE & (m.epoch = flow[s].epoch | m.epoch = 0)
        then
          -- DONE was lost, the source still waits. STATE with epoch 0
          -- answers the FREEZE of a reset egress.
          send(to_source[s], DONE, flow[s].epoch, true, 0, flow[s].expected);
        endif;

      case ASK:
        -- A resync already running answers the ask
        if flow[s].resync = IDLE then
          flow[s].trigger := true;
        endif;

      else
        error "unexpected entry at egress";
    endswitch;
  end;
end;

-- ----------------------------------------------------------------------------
-- Egress rules
-- ----------------------------------------------------------------------------

ruleset s : source_t; c : cell_t do
  rule "cell arrives"
    flight[s][c]
  ==>
  begin
    flight[s][c] := false;
    -- After an egress reset the cell is dropped at its header, no slot taken.
    if !flow[s].blind then
      assert c >= flow[s].expected "stale or duplicate cell";
      assert c < flow[s].expected + WINDOW "cell beyond window";
      assert !flow[s].present[c] "duplicate cell";
      assert free > 0 "cell without a free slot";
      -- A return can overtake cells sent before the flush, so accounted
      -- may already have passed granted. The reservation still holds.
      assert flow[s].reserved > flow[s].accounted "cell without a reservation";
      free := free - 1;
      flow[s].accounted := flow[s].accounted + 1;
      flow[s].present[c] := true;
    endif;
  end;

  rule "link fails"
    LINKFAIL = 1 & flight[s][c] & faults < FAULTS
  ==>
  begin
    faults := faults + 1;
    flight[s][c] := false;
    flow[s].trigger := true;
  end;
end;

ruleset s : source_t do
  rule "release"
    flow[s].expected < MAXSEQ & flow[s].present[flow[s].expected]
  ==>
  begin
    release(s);
  end;

  -- The loss timeout exceeds the fabric latency, so a sequence is declared
  -- lost only when its cell is no longer in flight.
  rule "declare loss"
    flow[s].expected < MAXSEQ & !flow[s].blind
    & !flow[s].present[flow[s].expected] & !flight[s][flow[s].expected]
    & (held(s) > 0
       | (flow[s].resync = DRAINING & flow[s].mark > flow[s].expected))
  ==>
  begin
    flow[s].accounted := flow[s].accounted + 1;
    unreserved := unreserved + 1;
    flow[s].broken := true;
    flow[s].expected := flow[s].expected + 1;
    settle(s);
  end;

  rule "reserve"
    turn = s & flow[s].resync = IDLE & !flow[s].blind
    & flow[s].demand > flow[s].reserved
    & unreserved >= flow[s].demand - flow[s].reserved
  ==>
  begin
    unreserved := unreserved - (flow[s].demand - flow[s].reserved);
    flow[s].reserved := flow[s].demand;
    turn := (s + 1) % SOURCES;
  end;

  rule "reservation turn passes"
    turn = s
    & !(flow[s].resync = IDLE & !flow[s].blind
        & flow[s].demand > flow[s].reserved)
    & exists t : source_t do flow[t].demand > flow[t].reserved endexists
  ==>
  begin
    turn := (s + 1) % SOURCES;
  end;

  rule "grant"
    flow[s].resync = IDLE & !flow[s].blind
    & flow[s].granted < flow[s].reserved
  ==>
  var
    amount : count_t;
  begin
    amount := flow[s].reserved - flow[s].granted;
    if amount > UNIT then amount := UNIT; endif;
    if held(s) + flow[s].granted - flow[s].accounted + amount <= WINDOW then
      flow[s].granted := flow[s].granted + amount;
      grant(s);
    endif;
  end;

  rule "grant timer"
    flow[s].resync = IDLE & !flow[s].blind
    & flow[s].granted > flow[s].accounted & !holds(to_source[s], GRANT)
  ==>
  begin
    grant(s);
  end;

  -- ------------------------------------------------------------------------
  -- Resync at the egress
  -- ------------------------------------------------------------------------

  rule "resync starts"
    flow[s].trigger & flow[s].resync = IDLE
  ==>
  begin
    flow[s].trigger := false;
    if !flow[s].blind then
      flow[s].epoch := advance(flow[s].epoch);
    endif;
    flow[s].resync := FREEZING;
    send(to_source[s], FREEZE, flow[s].epoch, true, 0, 0);
  end;

  rule "freeze timer"
    flow[s].resync = FREEZING & !holds(to_source[s], FREEZE)
  ==>
  begin
    send(to_source[s], FREEZE, flow[s].epoch, true, 0, 0);
  end;

  -- The drain lasts past the fabric latency, so it ends only when no cell
  -- of the flow is in flight.
  rule "resync done"
    flow[s].resync = DRAINING & flow[s].expected >= flow[s].mark
    & in_flight(s) = 0 & held(s) = 0
  ==>
  var
    carry : count_t;
  begin
    -- Carry the open reservation, but never more than the source still
    -- asks for, because returns sent during the resync were ignored.
    carry := 0;
    if flow[s].reserved > flow[s].accounted then
      carry := flow[s].reserved - flow[s].accounted;
    endif;
    if carry > flow[s].cells then
      unreserved := unreserved + carry - flow[s].cells;
      carry := flow[s].cells;
    endif;
    -- An open packet whose last cell was lost is closed here when the
    -- source reports a packet boundary, because no later cell will close it.
    if flow[s].known & !flow[s].inside then
      unreserved := unreserved + flow[s].chain;
      free := free + flow[s].chain;
      flow[s].chain  := 0;
      flow[s].broken := false;
    endif;
    if !flow[s].known then
      unreserved := unreserved + carry + flow[s].chain;
      free := free + flow[s].chain;
      flow[s].chain  := 0;
      flow[s].broken := false;
      carry := 0;
    endif;
    clear_flow(s);
    flow[s].demand   := carry;
    flow[s].reserved := carry;
    flow[s].blind    := false;
    flow[s].resync   := IDLE;

    -- The drain outlasts the fabric latency, so no entry sent before it
    -- is still on its way.
    for e : entry_t do
      drop(to_egress[s][e]);
      drop(to_source[s][e]);
    endfor;
    send(to_source[s], DONE, flow[s].epoch, true, 0, flow[s].expected);
  end;
end;

-- ----------------------------------------------------------------------------
-- Output, loss of control entries, resets
-- ----------------------------------------------------------------------------

rule "output cell"
  output > 0
==>
begin
  output := output - 1;
  free := free + 1;
  unreserved := unreserved + 1;
end;

ruleset s : source_t; e : entry_t do
  rule "entry to egress lost"
    to_egress[s][e].valid
  ==>
  begin
    drop(to_egress[s][e]);
    sort(to_egress[s]);
  end;

  rule "entry to source lost"
    to_source[s][e].valid
  ==>
  begin
    drop(to_source[s][e]);
    sort(to_source[s]);
  end;
end;

ruleset s : source_t do
  rule "source reset"
    SRCRESET = 1 & faults < FAULTS
  ==>
  begin
    faults := faults + 1;
    clear_voq(s);
    voq[s].offered := 0;
    voq[s].demand  := 0;
    voq[s].granted := 0;
    voq[s].used    := 0;
    voq[s].given   := 0;
    voq[s].nextseq := 0;
    voq[s].known   := false;
    voq[s].frozen  := false;
    undefine voq[s].epoch;
  end;
end;

rule "egress reset"
  EGRRESET = 1 & faults < FAULTS
==>
begin
  faults := faults + 1;
  for s : source_t do
    clear_flow(s);
    for c : cell_t do flow[s].present[c] := false; endfor;
    flow[s].expected := 0;
    flow[s].chain    := 0;
    flow[s].broken   := false;
    flow[s].epoch    := 0;
    flow[s].resync   := IDLE;
    flow[s].trigger  := true;
    flow[s].blind    := true;
    flow[s].known    := false;
    flow[s].cells    := 0;
    flow[s].inside   := false;
    flow[s].mark     := 0;
  endfor;
  free       := SLOTS;
  unreserved := SLOTS;
  output     := 0;
  turn       := 0;
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------

-- The relations start in epoch 1, as after their power-up resync.
startstate "reset"
begin
  for s : source_t do
    clear_voq(s);
    voq[s].offered := 0;
    voq[s].demand  := 0;
    voq[s].granted := 0;
    voq[s].used    := 0;
    voq[s].given   := 0;
    voq[s].nextseq := 0;
    voq[s].epoch   := 1;
    voq[s].known   := true;
    voq[s].frozen  := false;
    voq[s].answer  := 0;

    clear_flow(s);
    for c : cell_t do
      flow[s].present[c] := false;
      flight[s][c]       := false;
      last[s][c]         := false;
    endfor;
    flow[s].expected := 0;
    flow[s].chain    := 0;
    flow[s].broken   := false;
    flow[s].epoch    := 1;
    flow[s].resync   := IDLE;
    flow[s].trigger  := false;
    flow[s].blind    := false;
    flow[s].known    := true;
    flow[s].cells    := 0;
    flow[s].inside   := false;
    flow[s].mark     := 0;

    for e : entry_t do
      drop(to_egress[s][e]);
      drop(to_source[s][e]);
    endfor;
  endfor;
  free       := SLOTS;
  unreserved := SLOTS;
  output     := 0;
  turn       := 0;
  faults     := 0;
  flushes    := 0;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "free space accounting"
  unreserved + outstanding() = free;

invariant "no slot over-granted"
  outstanding() <= free;

invariant "granted within reserved"
  forall s : source_t do
    flow[s].resync != IDLE | flow[s].granted <= flow[s].reserved
  endforall;

function quiet() : boolean;
begin
  return forall s : source_t do
    voq[s].packet[0] = 0 & in_flight(s) = 0 & held(s) = 0
    & flow[s].resync = IDLE & !flow[s].trigger & !voq[s].frozen
    & voq[s].known & !flow[s].blind
    & forall e : entry_t do
        !to_egress[s][e].valid & !to_source[s][e].valid
      endforall
  endforall & output = 0;
end;

function balanced() : boolean;
begin
  return (free = SLOTS & unreserved = SLOTS
   & forall s : source_t do
       flow[s].reserved = flow[s].accounted
       & flow[s].granted = flow[s].accounted
       & flow[s].demand = flow[s].accounted
       & flow[s].chain = 0
       & voq[s].granted = voq[s].used & voq[s].demand = voq[s].used
       & flow[s].expected = voq[s].nextseq
     endforall);
end;

-- Balanced idle is the only state allowed to stop, so a run with stuck
-- detection flags every other state without a successor.
rule "balanced idle"
  quiet() & balanced()
==>
begin
end;

-- A leak or a deadlock shows as a state from which no balanced idle
-- state can be reached.
liveness "balanced idle always reachable"
  quiet() & balanced();
