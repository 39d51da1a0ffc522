-- Load-store unit protocol at the message level: L1 line, MSHRs, PMT, memory side

const
  NUM_WORDS : 2;
  NUM_TARGETS : 2;
  MEMQ_ENTRIES : 2;
  FILL_ENTRIES : 2;
  MAX_VALUE : 2;

  -- Plan rules that the model corrected (0 = the rule as first written)
  FIX_STORE_INVALIDATE : 1;
  FIX_COMPLETE_AFTER_A3 : 1;

  -- Planted bugs (0 = off), each must be caught
  BUG_MERGE_CLOSED : 0;
  BUG_STORE_NO_STALE : 0;
  BUG_INVALIDATE_NO_STALE : 0;
  BUG_NO_ACK_WAIT : 0;
  BUG_SECOND_OPEN_MSHR : 0;

type
  warp_t : scalarset(2);
  entry_t : scalarset(2);
  mshr_t : scalarset(2);
  word_t : 0..NUM_WORDS-1;
  value_t : 0..MAX_VALUE;
  target_index_t : 0..NUM_TARGETS-1;
  target_count_t : 0..NUM_TARGETS;
  mask_t : array [word_t] of boolean;
  data_t : array [word_t] of value_t;

  -- A fault micro-op has every lane faulted (unknown opcode) and emits no access
  op_e : enum { OP_LOAD, OP_BYPASS, OP_STORE, OP_FAULT };

  -- P_SPLIT: left A2, its access not yet past A3
  pmt_state_e : enum { P_FREE, P_SPLIT, P_WAIT, P_DONE };

  pmt_rec : record
    state : pmt_state_e;
    warp : warp_t;
    op : op_e;
    words : mask_t;
    store_data : data_t;
    pending : mask_t;
    expect : data_t;
    acks : 0..1;
    wrote : boolean;
    failed : boolean;
    pre_invalidate : boolean;
  end;

  -- M_READ: read queued or at memory; M_FILLED: fill in the fill buffer;
  -- M_SERVE: fill has passed A3, targets being served
  mshr_state_e : enum { M_FREE, M_READ, M_FILLED, M_SERVE };

  target_rec : record
    entry : entry_t;
    words : mask_t;
  end;

  mshr_rec : record
    state : mshr_state_e;
    stale : boolean;
    bypass : boolean;
    count : target_count_t;
    served : target_count_t;
    limit : target_count_t;
    target : array [target_index_t] of target_rec;
    data : data_t;
    failed : boolean;
    old : boolean;
  end;

  fill_rec : record
    mshr : mshr_t;
    data : data_t;
    failed : boolean;
    old : boolean;
  end;

  memq_rec : record
    write : boolean;
    mshr : mshr_t;
    entry : entry_t;
    words : mask_t;
    data : data_t;
  end;

  read_response_rec : record
    valid : boolean;
    data : data_t;
    old : boolean;
  end;

var
  pmt : array [entry_t] of pmt_rec;
  split_queue : array [0..1] of entry_t;
  split_count : 0..2;
  done_queue : array [0..1] of entry_t;
  done_count : 0..2;

  mshr : array [mshr_t] of mshr_rec;
  fill : array [0..FILL_ENTRIES-1] of fill_rec;
  fill_count : 0..FILL_ENTRIES;

  l1_enable : boolean;
  l1_valid : boolean;
  l1_data : data_t;
  l1_old : boolean;

  memq : array [0..MEMQ_ENTRIES-1] of memq_rec;
  memq_count : 0..MEMQ_ENTRIES;

  memory : data_t;
  read_response : array [mshr_t] of read_response_rec;
  write_response : array [entry_t] of boolean;

  -- Ghost: memory contents in the order accesses pass A3
  ref : data_t;

-- Helpers

function words_overlap(a : mask_t; b : mask_t) : boolean;
begin
  for w : word_t do
    if a[w] & b[w] then return true; end;
  end;
  return false;
end;

function open_for_merge(m : mshr_t) : boolean;
begin
  if mshr[m].state = M_FREE then return false; end;
  if mshr[m].stale | mshr[m].bypass then return false; end;
  if mshr[m].state = M_SERVE then return BUG_MERGE_CLOSED = 1; end;
  return true;
end;

function merge_target_exists() : boolean;
begin
  for m : mshr_t do
    if open_for_merge(m) then return true; end;
  end;
  return false;
end;

function any_pending(e : entry_t) : boolean;
begin
  for w : word_t do
    if pmt[e].pending[w] then return true; end;
  end;
  return false;
end;

function l1_hit() : boolean;
begin
  return l1_valid & l1_enable;
end;

-- A warp's earlier micro-op still before A3
function older_before_a3(e : entry_t) : boolean;
begin
  for i := 0 to split_count - 1 do
    if split_queue[i] = e then return false; end;
    if pmt[split_queue[i]].warp = pmt[e].warp then return true; end;
  end;
  return false;
end;

procedure split_pop();
begin
  if split_count = 2 then
    split_queue[0] := split_queue[1];
  end;
  undefine split_queue[split_count - 1];
  split_count := split_count - 1;
end;

procedure memq_push_read(m : mshr_t);
begin
  assert memq_count < MEMQ_ENTRIES "memory queue overflow";
  memq[memq_count].write := false;
  memq[memq_count].mshr := m;
  memq_count := memq_count + 1;
end;

-- Header fields that no later step reads are dropped once the access passes A3
procedure drop_request(e : entry_t);
begin
  undefine pmt[e].warp;
  undefine pmt[e].words;
  undefine pmt[e].store_data;
end;

procedure record_expect(e : entry_t);
begin
  for w : word_t do
    if pmt[e].words[w] then pmt[e].expect[w] := ref[w]; end;
  end;
end;

procedure free_mshr(m : mshr_t);
begin
  undefine mshr[m];
  mshr[m].state := M_FREE;
  mshr[m].stale := false;
  mshr[m].bypass := false;
  mshr[m].count := 0;
  mshr[m].served := 0;
end;

procedure free_entry(e : entry_t);
begin
  undefine pmt[e];
  pmt[e].state := P_FREE;
end;

-- Serve one target's lanes from a fill
procedure serve_lanes(e : entry_t; words : mask_t; data : data_t; failed : boolean; old : boolean);
begin
  assert pmt[e].state = P_WAIT "target served for an entry not waiting";
  for w : word_t do
    if words[w] then
      assert pmt[e].pending[w] "lane served twice";
      pmt[e].pending[w] := false;
      if failed then
        pmt[e].failed := true;
      else
        assert data[w] = pmt[e].expect[w] "load returned a value other than the latest store before it";
        assert !(old & !pmt[e].pre_invalidate) "load after an invalidate returned data read before it";
      end;
      undefine pmt[e].expect[w];
    end;
  end;
end;

startstate
begin
  undefine pmt;
  for e : entry_t do
    pmt[e].state := P_FREE;
  end;
  undefine split_queue;
  split_count := 0;
  undefine done_queue;
  done_count := 0;
  for m : mshr_t do
    free_mshr(m);
  end;
  undefine fill;
  fill_count := 0;
  l1_enable := true;
  l1_valid := false;
  undefine l1_data;
  l1_old := false;
  undefine memq;
  memq_count := 0;
  for w : word_t do
    memory[w] := 1;
    ref[w] := 1;
  end;
  undefine read_response;
  for m : mshr_t do
    read_response[m].valid := false;
  end;
  for e : entry_t do
    write_response[e] := false;
  end;
end;

-- A0 to A2: a warp's micro-op takes a free PMT entry and leaves A2

ruleset e : entry_t; w : warp_t; op : op_e; words : 1..3; value : 1..MAX_VALUE do
  rule "accept"
    pmt[e].state = P_FREE & split_count < 2
    & (op = OP_STORE | value = 1)
  ==>
  begin
    pmt[e].state := P_SPLIT;
    pmt[e].warp := w;
    pmt[e].op := op;
    pmt[e].acks := 0;
    pmt[e].wrote := false;
    pmt[e].failed := op = OP_FAULT;
    pmt[e].pre_invalidate := false;
    for x : word_t do
      pmt[e].words[x] := words = 3 | words = x + 1;
      pmt[e].pending[x] := pmt[e].words[x] & (op = OP_LOAD | op = OP_BYPASS);
      if op = OP_STORE & pmt[e].words[x] then
        pmt[e].store_data[x] := value;
      end;
    end;
    if op = OP_FAULT then
      pmt[e].state := P_WAIT;
      drop_request(e);
    else
      split_queue[split_count] := e;
      split_count := split_count + 1;
    end;
  end;
end;

-- A3: the access at the head of the split queue

rule "A3 load hit"
  split_count > 0 & pmt[split_queue[0]].op = OP_LOAD & l1_hit()
==>
var e : entry_t;
begin
  e := split_queue[0];
  assert !older_before_a3(e) "warp order broken at A3";
  assert !l1_old "hit on a line read before an invalidate";
  record_expect(e);
  pmt[e].state := P_WAIT;
  serve_lanes(e, pmt[e].words, l1_data, false, false);
  drop_request(e);
  split_pop();
end;

ruleset m : mshr_t do
  rule "A3 load merge"
    split_count > 0 & pmt[split_queue[0]].op = OP_LOAD & !l1_hit()
    & open_for_merge(m) & mshr[m].count < NUM_TARGETS
  ==>
  var e : entry_t;
  begin
    e := split_queue[0];
    assert !older_before_a3(e) "warp order broken at A3";
    record_expect(e);
    pmt[e].state := P_WAIT;
    mshr[m].target[mshr[m].count].entry := e;
    mshr[m].target[mshr[m].count].words := pmt[e].words;
    mshr[m].count := mshr[m].count + 1;
    drop_request(e);
    split_pop();
  end;

  rule "A3 load or bypass allocates"
    split_count > 0
    & (pmt[split_queue[0]].op = OP_BYPASS
       | (pmt[split_queue[0]].op = OP_LOAD & !l1_hit()
          & (!merge_target_exists() | BUG_SECOND_OPEN_MSHR = 1)))
    & mshr[m].state = M_FREE & memq_count < MEMQ_ENTRIES
  ==>
  var e : entry_t;
  begin
    e := split_queue[0];
    assert !older_before_a3(e) "warp order broken at A3";
    record_expect(e);
    pmt[e].state := P_WAIT;
    mshr[m].state := M_READ;
    mshr[m].bypass := pmt[e].op = OP_BYPASS;
    mshr[m].stale := pmt[e].op = OP_BYPASS;
    mshr[m].count := 1;
    mshr[m].served := 0;
    mshr[m].target[0].entry := e;
    mshr[m].target[0].words := pmt[e].words;
    memq_push_read(m);
    drop_request(e);
    split_pop();
  end;
end;

rule "A3 store"
  split_count > 0 & pmt[split_queue[0]].op = OP_STORE & memq_count < MEMQ_ENTRIES
==>
var e : entry_t;
begin
  e := split_queue[0];
  assert !older_before_a3(e) "warp order broken at A3";
  memq_count := memq_count + 1;
  memq[memq_count - 1].write := true;
  memq[memq_count - 1].entry := e;
  memq[memq_count - 1].words := pmt[e].words;
  memq[memq_count - 1].data := pmt[e].store_data;
  for w : word_t do
    if pmt[e].words[w] then
      ref[w] := pmt[e].store_data[w];
    end;
  end;
  if l1_valid & (l1_enable | FIX_STORE_INVALIDATE = 1) then
    l1_valid := false;
    undefine l1_data;
    l1_old := false;
  end;
  if BUG_STORE_NO_STALE = 0 then
    for m : mshr_t do
      if mshr[m].state != M_FREE then
        mshr[m].stale := true;
      end;
    end;
  end;
  pmt[e].acks := 1;
  pmt[e].wrote := true;
  pmt[e].state := P_WAIT;
  drop_request(e);
  split_pop();
end;

-- A3 for a fill, then its targets through A5 one at a time

rule "A3 fill"
  fill_count > 0
==>
var m : mshr_t;
begin
  m := fill[0].mshr;
  assert mshr[m].state = M_FILLED "fill for an MSHR without a response";
  mshr[m].state := M_SERVE;
  mshr[m].data := fill[0].data;
  mshr[m].failed := fill[0].failed;
  mshr[m].old := fill[0].old;
  mshr[m].limit := mshr[m].count;
  if !mshr[m].stale & !mshr[m].bypass & !fill[0].failed & l1_enable then
    l1_valid := true;
    l1_data := fill[0].data;
    l1_old := fill[0].old;
  end;
  if fill_count = 2 then
    fill[0] := fill[1];
  end;
  undefine fill[fill_count - 1];
  fill_count := fill_count - 1;
end;

ruleset m : mshr_t do
  rule "A5 fill target"
    mshr[m].state = M_SERVE & mshr[m].served < mshr[m].count
  ==>
  var t : target_index_t;
  begin
    t := mshr[m].served;
    serve_lanes(mshr[m].target[t].entry, mshr[m].target[t].words,
                mshr[m].data, mshr[m].failed, mshr[m].old);
    mshr[m].served := mshr[m].served + 1;
    -- The planted merge bug also frees the number after the targets seen at the fill
    if mshr[m].served = mshr[m].count
       | (BUG_MERGE_CLOSED = 1 & mshr[m].served = mshr[m].limit) then
      free_mshr(m);
    end;
  end;
end;

-- PMT completion and the result port

ruleset e : entry_t do
  rule "PMT completes"
    (pmt[e].state = P_WAIT | (pmt[e].state = P_SPLIT & FIX_COMPLETE_AFTER_A3 = 0))
    & !any_pending(e) & (pmt[e].acks = 0 | BUG_NO_ACK_WAIT = 1)
  ==>
  begin
    pmt[e].state := P_DONE;
    done_queue[done_count] := e;
    done_count := done_count + 1;
  end;
end;

rule "result taken"
  done_count > 0
==>
var e : entry_t;
begin
  e := done_queue[0];
  assert pmt[e].state = P_DONE "result for an entry not complete";
  if pmt[e].op = OP_STORE then
    assert pmt[e].wrote & pmt[e].acks = 0 "store completed before its write was acknowledged";
  end;
  if pmt[e].op = OP_FAULT then
    assert pmt[e].failed "faulted micro-op returned without an error";
  end;
  free_entry(e);
  if done_count = 2 then
    done_queue[0] := done_queue[1];
  end;
  undefine done_queue[done_count - 1];
  done_count := done_count - 1;
end;

-- Memory side: accepts the queue head and performs it, answers in any order

rule "memory accepts"
  memq_count > 0
==>
var m : mshr_t;
var e : entry_t;
begin
  if memq[0].write then
    e := memq[0].entry;
    assert !write_response[e] "second write open for one entry";
    write_response[e] := true;
    for w : word_t do
      if memq[0].words[w] then
        memory[w] := memq[0].data[w];
      end;
    end;
  else
    m := memq[0].mshr;
    assert !read_response[m].valid "second read open for one MSHR";
    read_response[m].valid := true;
    read_response[m].data := memory;
    read_response[m].old := false;
  end;
  if memq_count = 2 then
    memq[0] := memq[1];
  end;
  undefine memq[memq_count - 1];
  memq_count := memq_count - 1;
end;

ruleset e : entry_t; failed : boolean do
  rule "memory acknowledges a write"
    write_response[e]
  ==>
  begin
    assert pmt[e].state = P_WAIT & pmt[e].acks = 1 "write acknowledge for an entry with no write outstanding";
    pmt[e].acks := 0;
    if failed then pmt[e].failed := true; end;
    write_response[e] := false;
  end;
end;

ruleset m : mshr_t; failed : boolean do
  rule "memory answers a read"
    read_response[m].valid
  ==>
  begin
    assert mshr[m].state = M_READ "read response for an MSHR with no read outstanding";
    assert fill_count < FILL_ENTRIES "fill buffer overflow";
    mshr[m].state := M_FILLED;
    fill[fill_count].mshr := m;
    fill[fill_count].failed := failed;
    fill[fill_count].old := read_response[m].old;
    if failed then
      for w : word_t do fill[fill_count].data[w] := 0; end;
    else
      fill[fill_count].data := read_response[m].data;
    end;
    fill_count := fill_count + 1;
    undefine read_response[m];
    read_response[m].valid := false;
  end;
end;

-- APB: invalidate and L1 enable

rule "APB invalidate"
  true
==>
begin
  l1_valid := false;
  undefine l1_data;
  l1_old := false;
  for m : mshr_t do
    if mshr[m].state != M_FREE then
      if BUG_INVALIDATE_NO_STALE = 0 then
        mshr[m].stale := true;
      end;
      if mshr[m].state = M_SERVE then
        mshr[m].old := true;
      end;
    end;
  end;
  for i := 0 to FILL_ENTRIES - 1 do
    if i < fill_count then fill[i].old := true; end;
  end;
  for m : mshr_t do
    if read_response[m].valid then read_response[m].old := true; end;
  end;
  for e : entry_t do
    if pmt[e].state = P_WAIT | pmt[e].state = P_DONE then
      pmt[e].pre_invalidate := true;
    end;
  end;
end;

rule "APB enable toggles"
  true
==>
begin
  l1_enable := !l1_enable;
end;

-- Ownership

invariant "one MSHR open to merges per line"
  forall m : mshr_t do
    forall n : mshr_t do
      (m != n & open_for_merge(m) & mshr[m].state != M_SERVE) -> !(open_for_merge(n) & mshr[n].state != M_SERVE)
    end
  end;

invariant "every pending lane held by an MSHR target"
  forall e : entry_t do
    forall w : word_t do
      (pmt[e].state = P_WAIT & pmt[e].pending[w]) ->
        (exists m : mshr_t do
           mshr[m].state != M_FREE &
           exists t : target_index_t do
             t >= mshr[m].served & t < mshr[m].count &
             mshr[m].target[t].entry = e & mshr[m].target[t].words[w]
           end
         end)
    end
  end;

invariant "a target is held once and names a waiting lane"
  forall m : mshr_t do
    mshr[m].state != M_FREE ->
      forall t : target_index_t do
        (t >= mshr[m].served & t < mshr[m].count) ->
          (pmt[mshr[m].target[t].entry].state = P_WAIT
           & forall w : word_t do
               mshr[m].target[t].words[w] -> pmt[mshr[m].target[t].entry].pending[w]
             end
           & forall n : mshr_t do
               forall u : target_index_t do
                 (mshr[n].state != M_FREE & u >= mshr[n].served & u < mshr[n].count
                  & !(n = m & u = t))
                 -> (mshr[n].target[u].entry != mshr[m].target[t].entry)
               end
             end)
      end
  end;

-- Data

invariant "a valid L1 line holds the latest stores"
  l1_valid -> (forall w : word_t do l1_data[w] = ref[w] end);

-- Deadlock freedom: from every state the unit can drain with the memory side
-- and the result port taking their turn
liveness "every micro-op can complete"
  forall e : entry_t do pmt[e].state = P_FREE end;
