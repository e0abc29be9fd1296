-- Read tracker messages: requesters, slots, IDs, beats, errors and kills

const
  NUM_CTX   : 2;
  NUM_REQ   : 2;
  NUM_TAGS  : 2;
  NUM_SLOTS : 3;
  NUM_IDS   : 2;
  MAX_BEATS : 2;

type
  ctx_t   : scalarset(NUM_CTX);
  req_t   : scalarset(NUM_REQ);
  tag_t   : scalarset(NUM_TAGS);
  slot_t  : scalarset(NUM_SLOTS);
  id_t    : scalarset(NUM_IDS);
  beat_t  : 0..MAX_BEATS-1;
  len_t   : 1..MAX_BEATS;
  count_t : 0..NUM_SLOTS;
  pos_t   : 0..NUM_SLOTS-1;
  epoch_t : 0..1;

  -- What a read really was, carried beside the messages and never read by the tracker
  ghost_t : record
    req   : req_t;
    ctx   : ctx_t;
    tag   : tag_t;
    epoch : epoch_t;
    len   : len_t;
    beat  : beat_t;
  end;

  -- Outstanding read of one requester tag
  read_t : record
    busy  : boolean;
    ctx   : ctx_t;
    epoch : epoch_t;
    len   : len_t;
    got   : array [beat_t] of boolean;
  end;

  -- Slot table entry of the tracker
  slot_rec_t : record
    valid : boolean;
    ctx   : ctx_t;
    req   : req_t;
    tag   : tag_t;
    len   : len_t;
    beat  : beat_t;
    drop  : boolean;
    epoch : epoch_t;  -- ghost, for checks only
  end;

  ar_t : record
    slot  : slot_t;
    id    : id_t;
    ghost : ghost_t;
  end;

  ctx_state_t : enum { OPEN, KILLED };

  context_t : record
    state  : ctx_state_t;
    epoch  : epoch_t;
    fault  : boolean;
  end;

var
  context  : array [ctx_t] of context_t;
  reads    : array [req_t] of array [tag_t] of read_t;
  slots    : array [slot_t] of slot_rec_t;
  id_queue : array [id_t] of record
               count : count_t;
               slot  : array [pos_t] of slot_t;
             end;
  ar_queue : record
               count : count_t;
               entry : array [pos_t] of ar_t;
             end;
  memory   : array [id_t] of record
               count : count_t;
               entry : array [pos_t] of ghost_t;
             end;

-- Count the slots that a context holds
function slots_of (c : ctx_t) : count_t;
var n : count_t;
begin
  n := 0;
  for s : slot_t do
    if slots[s].valid & slots[s].ctx = c then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function queued_slots () : count_t;
var n : count_t;
begin
  n := 0;
  for i : id_t do
    n := n + id_queue[i].count;
  endfor;
  return n;
end;

function issued_reads () : count_t;
var n : count_t;
begin
  n := ar_queue.count;
  for i : id_t do
    n := n + memory[i].count;
  endfor;
  return n;
end;

function free_slots () : count_t;
var n : count_t;
begin
  n := 0;
  for s : slot_t do
    if !slots[s].valid then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

procedure clear_read (r : req_t; t : tag_t);
begin
  undefine reads[r][t];
  reads[r][t].busy := false;
end;

procedure clear_slot (s : slot_t);
begin
  undefine slots[s];
  slots[s].valid := false;
end;

-- A requester issues a read and the tracker allocates a slot and an ID
ruleset r : req_t; t : tag_t; c : ctx_t; len : len_t; s : slot_t; i : id_t do
  rule "issue read"
    !reads[r][t].busy & context[c].state = OPEN & !slots[s].valid &
    id_queue[i].count < NUM_SLOTS
  ==>
  var g : ghost_t;
  begin
    reads[r][t].busy := true;
    reads[r][t].ctx := c;
    reads[r][t].epoch := context[c].epoch;
    reads[r][t].len := len;
    for b : beat_t do
      reads[r][t].got[b] := false;
    endfor;

    slots[s].valid := true;
    slots[s].ctx := c;
    slots[s].req := r;
    slots[s].tag := t;
    slots[s].len := len;
    slots[s].beat := 0;
    slots[s].drop := false;
    slots[s].epoch := context[c].epoch;

    id_queue[i].slot[id_queue[i].count] := s;
    id_queue[i].count := id_queue[i].count + 1;

    g.req := r;
    g.ctx := c;
    g.tag := t;
    g.epoch := context[c].epoch;
    g.len := len;
    g.beat := 0;
    ar_queue.entry[ar_queue.count].slot := s;
    ar_queue.entry[ar_queue.count].id := i;
    ar_queue.entry[ar_queue.count].ghost := g;
    ar_queue.count := ar_queue.count + 1;
  endrule;
endruleset;

-- The oldest allocated read goes out on AR
rule "send AR"
  ar_queue.count > 0
==>
var i : id_t;
begin
  i := ar_queue.entry[0].id;
  memory[i].entry[memory[i].count] := ar_queue.entry[0].ghost;
  memory[i].count := memory[i].count + 1;
  for k : 0..NUM_SLOTS-2 do
    if k + 1 < ar_queue.count then
      ar_queue.entry[k] := ar_queue.entry[k+1];
    endif;
  endfor;
  undefine ar_queue.entry[ar_queue.count-1];
  ar_queue.count := ar_queue.count - 1;
endrule;

-- Memory returns the next beat of the oldest read of an ID, beats of different IDs interleave
ruleset i : id_t; err : boolean do
  rule "return beat"
    memory[i].count > 0
  ==>
  var g : ghost_t;
      s : slot_t;
      c : ctx_t;
      last : boolean;
      free : boolean;
  begin
    g := memory[i].entry[0];
    last := (g.beat = g.len - 1);

    -- The tracker frees a slot on the beat that memory marks last
    free := last;

    if id_queue[i].count = 0 then
      error "beat on an ID with no read outstanding";
    endif;
    s := id_queue[i].slot[0];
    if !slots[s].valid then
      error "beat on a free slot";
    endif;
    c := slots[s].ctx;

    -- Route by the slot table, then check against what the read really was
    if slots[s].beat != g.beat then
      error "beat index differs from the beat returned";
    endif;
    if slots[s].drop | context[c].state = KILLED then
      if context[g.ctx].state = OPEN & context[g.ctx].epoch = g.epoch & !slots[s].drop then
        error "beat of a running context dropped";
      endif;
    else
      if slots[s].req != g.req | c != g.ctx | slots[s].tag != g.tag then
        error "beat routed to a requester or context that did not issue the read";
      endif;
      if g.epoch != context[c].epoch then
        error "beat of a killed context reached the reopened context";
      endif;
      if !reads[g.req][g.tag].busy | reads[g.req][g.tag].ctx != c then
        error "beat reached a requester with no such read";
      endif;
      if reads[g.req][g.tag].got[g.beat] then
        error "beat delivered twice";
      endif;
      if g.beat > 0 & !reads[g.req][g.tag].got[0] then
        error "second beat before the first";
      endif;
      reads[g.req][g.tag].got[g.beat] := true;
      if last then
        clear_read(g.req, g.tag);
      endif;
      if err then
        context[c].fault := true;
      endif;
    endif;

    -- Advance the slot, free it on its last beat
    if free then
      clear_slot(s);
      for k : 0..NUM_SLOTS-2 do
        if k + 1 < id_queue[i].count then
          id_queue[i].slot[k] := id_queue[i].slot[k+1];
        endif;
      endfor;
      undefine id_queue[i].slot[id_queue[i].count-1];
      id_queue[i].count := id_queue[i].count - 1;
    else
      slots[s].beat := slots[s].beat + 1;
    endif;
    if last then
      for k : 0..NUM_SLOTS-2 do
        if k + 1 < memory[i].count then
          memory[i].entry[k] := memory[i].entry[k+1];
        endif;
      endfor;
      undefine memory[i].entry[memory[i].count-1];
      memory[i].count := memory[i].count - 1;
    else
      memory[i].entry[0].beat := g.beat + 1;
    endif;
  endrule;
endruleset;

-- An abort, or a reported fault, kills a context: requesters forget its reads, slots drop
ruleset c : ctx_t do
  rule "kill"
    context[c].state = OPEN
  ==>
  begin
    context[c].state := KILLED;
    context[c].fault := false;
    for r : req_t do
      for t : tag_t do
        if reads[r][t].busy & reads[r][t].ctx = c then
          clear_read(r, t);
        endif;
      endfor;
    endfor;
    for s : slot_t do
      if slots[s].valid & slots[s].ctx = c then
        slots[s].drop := true;
      endif;
    endfor;
  endrule;

  -- Software reopens a context only once the tracker holds nothing of it
  rule "reopen"
    context[c].state = KILLED & slots_of(c) = 0
  ==>
  begin
    context[c].state := OPEN;
    context[c].epoch := 1 - context[c].epoch;
  endrule;
endruleset;

startstate
begin
  for c : ctx_t do
    context[c].state := OPEN;
    context[c].epoch := 0;
    context[c].fault := false;
  endfor;
  for r : req_t do
    for t : tag_t do
      clear_read(r, t);
    endfor;
  endfor;
  for s : slot_t do
    clear_slot(s);
  endfor;
  for i : id_t do
    undefine id_queue[i];
    id_queue[i].count := 0;
    undefine memory[i];
    memory[i].count := 0;
  endfor;
  undefine ar_queue;
  ar_queue.count := 0;
end;

-- Every valid slot waits on exactly one ID and every read on AR or in memory has its slot
invariant "slots accounted"
  NUM_SLOTS - free_slots() = queued_slots() & queued_slots() = issued_reads();

-- A slot of a killed context always drops its beats
invariant "killed slots drop"
  forall s : slot_t do
    slots[s].valid & context[slots[s].ctx].state = KILLED -> slots[s].drop
  endforall;

-- A slot of a running read is never marked to drop
invariant "open reads kept"
  forall s : slot_t do
    slots[s].valid & slots[s].drop ->
      context[slots[s].ctx].state = KILLED | slots[s].epoch != context[slots[s].ctx].epoch
  endforall;

-- A killed context can always drain and be reopened
liveness "kill drains"
  forall c : ctx_t do
    context[c].state = OPEN
  endforall;

-- A context that saw an error response can always be killed
liveness "fault kills"
  forall c : ctx_t do
    !context[c].fault
  endforall;
