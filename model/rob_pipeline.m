-- Read tracker pipeline, one rule per clock cycle

const
  NUM_CTX      : 2;
  NUM_TAGS     : 2;
  NUM_IDS      : 2;
  SLOTS_PER_ID : 2;
  NUM_SLOTS    : 4;  -- NUM_IDS * SLOTS_PER_ID
  MAX_BEATS    : 2;
  SKID_DEPTH   : 2;
  RESPONSES    : 1;  -- OKAY only, 2 adds error responses

type
  ctx_t   : 0..NUM_CTX-1;
  tag_t   : 0..NUM_TAGS-1;
  id_t    : 0..NUM_IDS-1;
  ptr_t   : 0..SLOTS_PER_ID-1;
  idcnt_t : 0..SLOTS_PER_ID;
  slot_t  : 0..NUM_SLOTS-1;
  slotcnt_t : 0..NUM_SLOTS;
  beat_t  : 0..MAX_BEATS-1;
  len_t   : 1..MAX_BEATS;
  epoch_t : 0..1;
  skid_t  : 0..SKID_DEPTH;
  event_t : 0..2;  -- none, kill context 0, reopen context 0
  request_t : 0..NUM_CTX*MAX_BEATS;  -- none, or context and length
  return_t  : 0..NUM_IDS*RESPONSES;  -- none, or ID and response

  -- What a read really was, carried beside the pipeline and never read by the tracker
  ghost_t : record
    ctx   : ctx_t;
    tag   : tag_t;
    epoch : epoch_t;
    len   : len_t;
    beat  : beat_t;
  end;

  read_t : record
    busy  : boolean;
    ctx   : ctx_t;
    epoch : epoch_t;
    got   : array [beat_t] of boolean;
  end;

  ar_t : record
    id    : id_t;
    ghost : ghost_t;
  end;

var
  -- Host and requester
  kill     : array [ctx_t] of boolean;
  epoch    : array [ctx_t] of epoch_t;
  reads    : array [tag_t] of read_t;

  -- Tracker state in flops
  id_wr_ptr  : array [id_t] of ptr_t;
  id_rd_ptr  : array [id_t] of ptr_t;
  id_count   : array [id_t] of idcnt_t;
  id_beat    : array [id_t] of beat_t;
  id_pick    : id_t;
  id_open    : boolean;
  free_count : slotcnt_t;
  slot_valid : array [slot_t] of boolean;
  slot_drop  : array [slot_t] of boolean;
  slot_ctx   : array [slot_t] of ctx_t;
  rd_out     : array [ctx_t] of slotcnt_t;
  fault_pend : array [ctx_t] of boolean;
  idle       : array [ctx_t] of boolean;

  -- Input register, with the read it holds
  in_reg : record
    valid : boolean;
    drop  : boolean;
    ghost : ghost_t;
  end;

  -- Slot table RAM and its read register
  table_tag  : array [slot_t] of tag_t;
  table_rdata : tag_t;

  -- AR skid buffer
  skid : record
    count : skid_t;
    entry : array [0..SKID_DEPTH-1] of ar_t;
  end;

  -- Returning beat stages
  r0 : record
    valid : boolean;
    id    : id_t;
    err   : boolean;
    last  : boolean;
    ghost : ghost_t;
  end;
  r1 : record
    valid : boolean;
    drop  : boolean;
    ctx   : ctx_t;
    beat  : beat_t;
    err   : boolean;
    ghost : ghost_t;
  end;

  -- Memory: reads of each ID in issue order
  memory : array [id_t] of record
    count : idcnt_t;
    entry : array [ptr_t] of ghost_t;
  end;

function slot_of (i : id_t; p : ptr_t) : slot_t;
begin
  return i * SLOTS_PER_ID + p;
end;

function slots_of (k : ctx_t) : slotcnt_t;
var n : slotcnt_t;
begin
  n := 0;
  for s : slot_t do
    if slot_valid[s] & slot_ctx[s] = k then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

procedure clear_read (t : tag_t);
begin
  undefine reads[t];
  reads[t].busy := false;
end;

-- One clock cycle: a request, a returning beat, AR ready and a host event are chosen freely.
-- Tags are alike, so a requester takes its lowest free tag.
ruleset request : request_t; beat_in : return_t; arready : boolean; event : event_t do
  rule "cycle"
    (request = 0 | exists k : tag_t do !reads[k].busy endexists) &
    (beat_in = 0 | memory[(beat_in - 1) / RESPONSES].count > 0) &
    (event = 0 | (event = 1 & !kill[0]) | (event = 2 & kill[0] & idle[0]))
  ==>
  var issue     : boolean;
      c         : ctx_t;
      t         : tag_t;
      len       : len_t;
      ret       : boolean;
      ri        : id_t;
      err       : boolean;
      id_found  : boolean;
      id_step   : id_t;
      id_next   : id_t;
      id_next_open : boolean;
      probe     : id_t;
      in_go     : boolean;
      in_room   : boolean;
      ar_ready  : boolean;
      ar_alloc  : boolean;
      slot_alloc : boolean;
      alloc_drop : boolean;
      alloc_slot : slot_t;
      ac        : ctx_t;
      r0_ok     : boolean;
      r0_free   : boolean;
      r0_slot   : slot_t;
      r0_ctx    : ctx_t;
      r0_drop   : boolean;
      rsp_valid : boolean;
      rd_fault  : boolean;
      fault_take : ctx_t;
      fault_ctx : ctx_t;
      fault_any : boolean;
      head      : ghost_t;
      rdata_next : tag_t;
      taken     : boolean;
      fault_was : array [ctx_t] of boolean;
      busy_now  : array [ctx_t] of boolean;
  begin
    fault_was := fault_pend;

    -- Decode the choices of this cycle
    issue := request != 0;
    undefine c;
    undefine len;
    undefine t;
    if issue then
      c := (request - 1) / MAX_BEATS;
      len := (request - 1) % MAX_BEATS + 1;
      for k : tag_t do
        if isundefined(t) & !reads[k].busy then
          t := k;
        endif;
      endfor;
    endif;
    ret := beat_in != 0;
    undefine ri;
    err := false;
    if ret then
      ri := (beat_in - 1) / RESPONSES;
      err := (beat_in - 1) % RESPONSES = 1;
    endif;

    -- Allocate a slot to the read in the input register on the ID picked last cycle
    in_go := skid.count < SKID_DEPTH & id_open;
    slot_alloc := in_reg.valid & in_go;
    in_room := !in_reg.valid | in_go;
    undefine ac;
    undefine alloc_slot;
    alloc_drop := false;
    if slot_alloc then
      ac := in_reg.ghost.ctx;
      alloc_slot := slot_of(id_pick, id_wr_ptr[id_pick]);
      alloc_drop := in_reg.drop | kill[ac];
    endif;

    -- Accept a request while a slot is left for it, drop it if its context is killed
    ar_ready := in_room & free_count > (in_reg.valid ? 1 : 0);
    ar_alloc := issue & ar_ready & !kill[c];

    -- Pick the ID of the next read from the counts before this cycle, rotating from the
    -- ID in use, which stays picked while no read uses it
    id_found := false;
    undefine id_step;
    for k : 0..NUM_IDS-2 do
      probe := (id_pick + NUM_IDS - 1 - k) % NUM_IDS;
      if id_count[probe] != SLOTS_PER_ID then
        id_found := true;
        id_step := probe;
      endif;
    endfor;
    if !slot_alloc & id_open then
      id_next := id_pick;
      id_next_open := true;
    elsif id_found then
      id_next := id_step;
      id_next_open := true;
    else
      id_next := id_pick;
      id_next_open := id_count[id_pick] != SLOTS_PER_ID &
                      !(slot_alloc & id_count[id_pick] = SLOTS_PER_ID - 1);
    endif;

    -- Look up the head slot of the registered beat's ID
    r0_ok := r0.valid & id_count[r0.id] != 0;
    if r0.valid & !r0_ok then
      error "beat on an ID with no read outstanding";
    endif;
    r0_free := r0_ok & r0.last;
    undefine r0_slot;
    undefine r0_ctx;
    r0_drop := false;
    if r0_ok then
      r0_slot := slot_of(r0.id, id_rd_ptr[r0.id]);
      r0_ctx := slot_ctx[r0_slot];
      r0_drop := slot_drop[r0_slot] | kill[r0_ctx];
    endif;

    -- Route the beat in the second stage and check it against its read
    rsp_valid := r1.valid & !r1.drop;
    if r1.valid & r1.drop & !kill[r1.ghost.ctx] & r1.ghost.epoch = epoch[r1.ghost.ctx] then
      error "beat of a running read dropped";
    endif;
    if rsp_valid then
      if r1.ctx != r1.ghost.ctx | table_rdata != r1.ghost.tag then
        error "beat routed to a context or tag that did not issue the read";
      endif;
      if r1.beat != r1.ghost.beat then
        error "beat index differs from the beat returned";
      endif;
      if !kill[r1.ctx] then
        if r1.ghost.epoch != epoch[r1.ctx] then
          error "beat of a killed context reached the reopened context";
        endif;
        if !reads[r1.ghost.tag].busy | reads[r1.ghost.tag].ctx != r1.ctx then
          error "beat reached a requester with no such read";
        endif;
        if reads[r1.ghost.tag].got[r1.beat] then
          error "beat delivered twice";
        endif;
        reads[r1.ghost.tag].got[r1.beat] := true;
        if r1.beat = r1.ghost.len - 1 then
          clear_read(r1.ghost.tag);
        endif;
      endif;
    endif;
    rd_fault := rsp_valid & r1.err;
    undefine fault_ctx;
    if rd_fault then
      fault_ctx := r1.ctx;
    endif;

    -- Pass one fault on per cycle, lowest context first
    fault_any := false;
    undefine fault_take;
    for k : 0..NUM_CTX-1 do
      if fault_pend[NUM_CTX-1-k] then
        fault_any := true;
        fault_take := NUM_CTX-1-k;
      endif;
    endfor;

    -- Read the slot table, old data on a write of the same slot
    undefine rdata_next;
    if r0_ok then
      rdata_next := table_tag[r0_slot];
    endif;

    -- Clock edge: requester records
    if ar_alloc then
      reads[t].busy := true;
      reads[t].ctx := c;
      reads[t].epoch := epoch[c];
      for b : beat_t do
        reads[t].got[b] := false;
      endfor;
    endif;

    -- Clock edge: AR skid and memory
    taken := skid.count > 0 & arready;
    if taken then
      head := skid.entry[0].ghost;
      memory[skid.entry[0].id].entry[memory[skid.entry[0].id].count] := head;
      memory[skid.entry[0].id].count := memory[skid.entry[0].id].count + 1;
      if skid.count = 2 then
        skid.entry[0] := skid.entry[1];
      endif;
      undefine skid.entry[skid.count-1];
      skid.count := skid.count - 1;
    endif;
    if slot_alloc then
      skid.entry[skid.count].id := id_pick;
      skid.entry[skid.count].ghost := in_reg.ghost;
      skid.count := skid.count + 1;
    endif;

    -- Clock edge: second beat stage
    r1.valid := r0_ok;
    if r0_ok then
      r1.drop := r0_drop;
      r1.ctx := r0_ctx;
      r1.beat := id_beat[r0.id];
      r1.err := r0.err;
      r1.ghost := r0.ghost;
      table_rdata := rdata_next;
    else
      undefine r1.drop;
      undefine r1.ctx;
      undefine r1.beat;
      undefine r1.err;
      undefine r1.ghost;
      undefine table_rdata;
    endif;

    -- Clock edge: ID rings, slots and counts
    if r0_ok then
      if r0.last then
        id_beat[r0.id] := 0;
      else
        id_beat[r0.id] := 1;
      endif;
    endif;
    if r0_free then
      id_rd_ptr[r0.id] := (id_rd_ptr[r0.id] + 1) % SLOTS_PER_ID;
      id_count[r0.id] := id_count[r0.id] - 1;
      slot_valid[r0_slot] := false;
      slot_drop[r0_slot] := false;
      undefine slot_ctx[r0_slot];
      undefine table_tag[r0_slot];
      rd_out[r0_ctx] := rd_out[r0_ctx] - 1;
    endif;
    for s : slot_t do
      if slot_valid[s] & kill[slot_ctx[s]] & !(r0_free & s = r0_slot) then
        slot_drop[s] := true;
      endif;
    endfor;
    if slot_alloc then
      id_wr_ptr[id_pick] := (id_wr_ptr[id_pick] + 1) % SLOTS_PER_ID;
      id_count[id_pick] := id_count[id_pick] + 1;
      slot_valid[alloc_slot] := true;
      slot_drop[alloc_slot] := alloc_drop;
      slot_ctx[alloc_slot] := ac;
      table_tag[alloc_slot] := in_reg.ghost.tag;
      rd_out[ac] := rd_out[ac] + 1;
    endif;
    if slot_alloc & !r0_free then
      free_count := free_count - 1;
    elsif !slot_alloc & r0_free then
      free_count := free_count + 1;
    endif;
    id_pick := id_next;
    id_open := id_next_open;

    -- Clock edge: idle flags register the counts after this edge, so a read
    -- accepted just before a kill keeps its context busy. A read in the input
    -- register or accepted into it and a beat in its lookup cycle count too.
    for k : ctx_t do
      busy_now[k] := (in_reg.valid & in_reg.ghost.ctx = k) | (ar_alloc & c = k) |
                     (r0_ok & r0_ctx = k);
      idle[k] := rd_out[k] = 0 & !fault_was[k] & !busy_now[k];
    endfor;

    -- Clock edge: input register
    if in_room then
      if ar_alloc then
        in_reg.valid := true;
        in_reg.drop := false;
        in_reg.ghost.ctx := c;
        in_reg.ghost.tag := t;
        in_reg.ghost.epoch := epoch[c];
        in_reg.ghost.len := len;
        in_reg.ghost.beat := 0;
      else
        undefine in_reg;
        in_reg.valid := false;
      endif;
    elsif kill[in_reg.ghost.ctx] then
      in_reg.drop := true;
    endif;

    -- Clock edge: faults
    if fault_any then
      fault_pend[fault_take] := false;
    endif;
    if rd_fault then
      fault_pend[fault_ctx] := true;
    endif;

    -- Clock edge: registered beat from the port
    if ret then
      head := memory[ri].entry[0];
      r0.valid := true;
      r0.id := ri;
      r0.err := err;
      r0.last := head.beat = head.len - 1;
      r0.ghost := head;
      if head.beat = head.len - 1 then
        for k : 0..SLOTS_PER_ID-2 do
          if k + 1 < memory[ri].count then
            memory[ri].entry[k] := memory[ri].entry[k+1];
          endif;
        endfor;
        undefine memory[ri].entry[memory[ri].count-1];
        memory[ri].count := memory[ri].count - 1;
      else
        memory[ri].entry[0].beat := head.beat + 1;
      endif;
    else
      undefine r0;
      r0.valid := false;
    endif;

    -- Clock edge: host kills or reopens context 0 while context 1 runs; requesters forget a killed context
    if event = 1 then
      kill[0] := true;
      for k : tag_t do
        if reads[k].busy & reads[k].ctx = 0 then
          clear_read(k);
        endif;
      endfor;
    elsif event = 2 then
      kill[0] := false;
      epoch[0] := 1 - epoch[0];
    endif;
  endrule;
endruleset;

startstate
begin
  for k : ctx_t do
    kill[k] := false;
    epoch[k] := 0;
    rd_out[k] := 0;
    fault_pend[k] := false;
    idle[k] := true;
  endfor;
  for k : tag_t do
    clear_read(k);
  endfor;
  for i : id_t do
    id_wr_ptr[i] := 0;
    id_rd_ptr[i] := 0;
    id_count[i] := 0;
    id_beat[i] := 0;
    undefine memory[i];
    memory[i].count := 0;
  endfor;
  id_pick := 0;
  id_open := true;
  free_count := NUM_SLOTS;
  undefine in_reg;
  in_reg.valid := false;
  for s : slot_t do
    slot_valid[s] := false;
    slot_drop[s] := false;
    undefine slot_ctx[s];
    undefine table_tag[s];
  endfor;
  undefine table_rdata;
  undefine skid;
  skid.count := 0;
  undefine r0;
  r0.valid := false;
  undefine r1;
  r1.valid := false;
end;

-- Counts agree with the slots held
invariant "read counts"
  forall k : ctx_t do
    rd_out[k] = slots_of(k)
  endforall;

-- A killed context shows idle only when it holds no slot and no read waits for one
invariant "quiesced holds nothing"
  forall k : ctx_t do
    idle[k] & kill[k] -> slots_of(k) = 0 & !(in_reg.valid & in_reg.ghost.ctx = k)
  endforall;

-- The free count holds every slot not in use and keeps one for the read in the input register
invariant "free count"
  free_count + rd_out[0] + rd_out[1] = NUM_SLOTS &
  (in_reg.valid -> free_count > 0)

-- The ID picked ahead has room whenever it is marked open
invariant "picked ID has room"
  id_open -> id_count[id_pick] != SLOTS_PER_ID;

-- A killed context can always drain and be reopened
liveness "kill drains"
  forall k : ctx_t do
    !kill[k]
  endforall;
