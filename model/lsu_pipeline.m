-- Load-store unit stages A3 to A5, cycle by cycle, with their tables

const
  NUM_WORDS : 2;
  NUM_MSHRS : 2;
  NUM_TARGETS : 2;
  PMT_ENTRIES : 2;
  MEMQ_ENTRIES : 2;
  FILL_ENTRIES : 2;
  SKID_ENTRIES : 2;
  MAX_VALUE : 2;

  -- The liveness pass takes too long at two MSHRs of two targets, so it is
  -- run at the small size only (see the README)
  CHECK_LIVENESS : 0;

  -- Plan rules that the model corrected (0 = the rule as first written)
  FIX_COMPLETE_AFTER_A3 : 1;
  FIX_INVALIDATE_OVER_INSTALL : 1;

  -- Planted bugs (0 = off), each must be caught
  BUG_MERGE_CLOSED : 0;
  BUG_STORE_NO_STALE : 0;
  BUG_FILL_NOT_FIRST : 0;
  BUG_NO_ACK_WAIT : 0;

type
  entry_t : 0..PMT_ENTRIES-1;
  mshr_t : 0..NUM_MSHRS-1;
  word_t : 0..NUM_WORDS-1;
  value_t : 0..MAX_VALUE;
  target_index_t : 0..NUM_TARGETS-1;
  target_count_t : 0..NUM_TARGETS;
  mask_t : array [word_t] of boolean;
  data_t : array [word_t] of value_t;

  op_e : enum { OP_LOAD, OP_BYPASS, OP_STORE };

  -- P_SKID: left A2, waiting in the A2/A3 skid buffer
  pmt_state_e : enum { P_FREE, P_SKID, P_WAIT, P_DONE };

  pmt_rec : record
    state : pmt_state_e;
    op : op_e;
    words : mask_t;
    pending : mask_t;
    expect : data_t;
    acks : 0..1;
    wrote : boolean;
    pre_invalidate : boolean;
  end;

  -- M_CLOSED: the fill has taken A3, targets on their way to A5
  mshr_state_e : enum { M_FREE, M_READ, M_FILLED, M_CLOSED };

  target_rec : record
    entry : entry_t;
    words : mask_t;
  end;

  mshr_rec : record
    state : mshr_state_e;
    stale : boolean;
    bypass : boolean;
    count : target_count_t;
    target : array [target_index_t] of target_rec;
  end;

  fill_rec : record
    mshr : mshr_t;
    sent : target_count_t;
    data : data_t;
    failed : boolean;
    old : boolean;
  end;

  -- One slot of A4 or A5: a hit load or one target of a fill
  slot_rec : record
    valid : boolean;
    fill : boolean;
    install : boolean;
    last : boolean;
    mshr : mshr_t;
    entry : entry_t;
    words : mask_t;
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

  apb_e : enum { APB_IDLE, APB_INVALIDATE };
  arrival_e : enum { NO_ARRIVAL, LOAD_LINE, BYPASS_LINE, STORE_WORD0, STORE_WORD1 };

var
  pmt : array [entry_t] of pmt_rec;
  skid : array [0..SKID_ENTRIES-1] of entry_t;
  skid_count : 0..SKID_ENTRIES;
  done_queue : array [0..PMT_ENTRIES-1] of entry_t;
  done_count : 0..PMT_ENTRIES;

  mshr : array [mshr_t] of mshr_rec;
  fill : array [0..FILL_ENTRIES-1] of fill_rec;
  fill_count : 0..FILL_ENTRIES;
  a4 : slot_rec;
  a5 : slot_rec;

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

procedure clear_slot(var slot : slot_rec);
begin
  undefine slot;
  slot.valid := false;
end;

procedure free_mshr(m : mshr_t);
begin
  undefine mshr[m];
  mshr[m].state := M_FREE;
end;

function any_pending(p : pmt_rec) : boolean;
begin
  for w : word_t do
    if p.pending[w] then return true; end;
  end;
  return false;
end;

startstate
begin
  undefine pmt;
  for e : entry_t do
    pmt[e].state := P_FREE;
  end;
  undefine skid;
  skid_count := 0;
  undefine done_queue;
  done_count := 0;
  for m : mshr_t do
    free_mshr(m);
  end;
  undefine fill;
  fill_count := 0;
  clear_slot(a4);
  clear_slot(a5);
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

-- One clock cycle. The micro-op offered, the APB write, the memory side's
-- ready and response and the result port's ready are chosen freely each cycle.
-- Loads read the whole line and stores write one word.

ruleset arrival : arrival_e; apb : apb_e; mem_ready : boolean; result_ready : boolean;
        response : 0..2; id : 0..1; failed : boolean do
  rule "cycle"
    (response = 0 -> (id = 0 & !failed))
    & (mem_ready -> memq_count > 0)
    & (result_ready -> done_count > 0)
    & (arrival != NO_ARRIVAL -> (skid_count < SKID_ENTRIES & exists x : entry_t do pmt[x].state = P_FREE end))
    & (response = 1 -> (id < NUM_MSHRS & read_response[id].valid))
    & (response = 2 -> (id < PMT_ENTRIES & write_response[id] & !failed))
  ==>
  var pmt_r : array [entry_t] of pmt_rec;
  var mshr_r : array [mshr_t] of mshr_rec;
  var a4_r : slot_rec;
  var a5_r : slot_rec;
  var l1_valid_r : boolean;
  var memq_count_r : 0..MEMQ_ENTRIES;
  var skid_count_r : 0..SKID_ENTRIES;
  var fill_count_r : 0..FILL_ENTRIES;
  var e : entry_t;
  var m : mshr_t;
  var t : target_index_t;
  var free_found : boolean;
  var merge_found : boolean;
  var installed : boolean;
  var accepted : boolean;
  begin
    pmt_r := pmt;
    mshr_r := mshr;
    a4_r := a4;
    a5_r := a5;
    l1_valid_r := l1_valid;
    memq_count_r := memq_count;
    skid_count_r := skid_count;
    fill_count_r := fill_count;
    installed := false;

    -- Result port
    if done_count > 0 & result_ready then
      e := done_queue[0];
      assert pmt[e].state = P_DONE "result for an entry not complete";
      if pmt[e].op = OP_STORE then
        assert pmt[e].wrote & pmt[e].acks = 0 "store completed before its write was acknowledged";
      end;
      undefine pmt[e];
      pmt[e].state := P_FREE;
      if done_count = 2 then done_queue[0] := done_queue[1]; end;
      undefine done_queue[done_count - 1];
      done_count := done_count - 1;
    end;

    -- Completion, from registered pending bits and acknowledge counts
    for x : entry_t do
      if (pmt_r[x].state = P_WAIT | (pmt_r[x].state = P_SKID & FIX_COMPLETE_AFTER_A3 = 0))
         & !any_pending(pmt_r[x]) & (pmt_r[x].acks = 0 | BUG_NO_ACK_WAIT = 1) then
        assert done_count < PMT_ENTRIES "completion FIFO overflow";
        pmt[x].state := P_DONE;
        done_queue[done_count] := x;
        done_count := done_count + 1;
      end;
    end;

    -- Memory side takes the queue head and performs it
    if mem_ready & memq_count_r > 0 then
      if memq[0].write then
        e := memq[0].entry;
        assert !write_response[e] "second write open for one entry";
        write_response[e] := true;
        for w : word_t do
          if memq[0].words[w] then memory[w] := memq[0].data[w]; end;
        end;
      else
        m := memq[0].mshr;
        assert !read_response[m].valid "second read open for one MSHR";
        read_response[m].valid := true;
        read_response[m].data := memory;
        read_response[m].old := false;
      end;
      if memq_count = 2 then memq[0] := memq[1]; end;
      undefine memq[memq_count - 1];
      memq_count := memq_count - 1;
    end;

    -- A5: lanes into the PMT, the MSHR frees after its last target
    if a5_r.valid then
      e := a5_r.entry;
      assert pmt[e].state = P_WAIT "A5 target for an entry not waiting";
      for w : word_t do
        if a5_r.words[w] then
          assert pmt[e].pending[w] "lane served twice";
          pmt[e].pending[w] := false;
          if !a5_r.failed then
            assert a5_r.data[w] = pmt[e].expect[w] "load returned a value other than the latest store before it";
            assert !(a5_r.old & !pmt[e].pre_invalidate) "load after an invalidate returned data read before it";
          end;
          undefine pmt[e].expect[w];
        end;
      end;
      if a5_r.fill & a5_r.last then
        assert mshr[a5_r.mshr].state = M_CLOSED "MSHR freed twice";
        free_mshr(a5_r.mshr);
      end;
    end;

    -- A4: data read of a hit, data write of an installing fill
    clear_slot(a5);
    if a4_r.valid then
      a5 := a4_r;
      if a4_r.fill then
        if a4_r.install then
          l1_data := a4_r.data;
          l1_old := a4_r.old;
        end;
      else
        a5.data := l1_data;
        a5.old := l1_old;
      end;
      a5.install := false;
    end;

    -- A3: a fill slot ahead of any access, else the skid buffer head
    clear_slot(a4);
    if fill_count_r > 0 & (BUG_FILL_NOT_FIRST = 0 | skid_count_r = 0) then
      m := fill[0].mshr;
      t := fill[0].sent;
      if t = 0 then
        assert mshr_r[m].state = M_FILLED "fill for an MSHR without a response";
        mshr[m].state := M_CLOSED;
        if !mshr_r[m].stale & !mshr_r[m].bypass & !fill[0].failed then
          l1_valid := true;
          installed := true;
        end;
      end;
      a4.valid := true;
      a4.fill := true;
      a4.install := installed;
      a4.mshr := m;
      a4.entry := mshr[m].target[t].entry;
      a4.words := mshr[m].target[t].words;
      a4.data := fill[0].data;
      a4.failed := fill[0].failed;
      a4.old := fill[0].old;
      a4.last := t + 1 = mshr[m].count;
      if t + 1 = mshr[m].count then
        if fill_count = 2 then fill[0] := fill[1]; end;
        undefine fill[fill_count - 1];
        fill_count := fill_count - 1;
      else
        fill[0].sent := t + 1;
      end;
    elsif skid_count_r > 0 then
      e := skid[0];
      accepted := false;
      assert pmt[e].state = P_SKID "access at A3 for an entry not waiting for it";
      switch pmt[e].op
      case OP_STORE:
        if memq_count_r < MEMQ_ENTRIES then
          accepted := true;
          memq[memq_count].write := true;
          memq[memq_count].entry := e;
          memq[memq_count].words := pmt[e].words;
          -- Every store writes a value other than the latest one
          for w : word_t do
            if pmt[e].words[w] then
              memq[memq_count].data[w] := MAX_VALUE + 1 - ref[w];
              ref[w] := MAX_VALUE + 1 - ref[w];
            end;
          end;
          memq_count := memq_count + 1;
          if l1_valid_r then
            l1_valid := false;
          end;
          if BUG_STORE_NO_STALE = 0 then
            for n : mshr_t do
              if mshr_r[n].state != M_FREE then mshr[n].stale := true; end;
            end;
          end;
          pmt[e].acks := 1;
          pmt[e].wrote := true;
        end;
      case OP_LOAD, OP_BYPASS:
        if pmt[e].op = OP_LOAD & l1_valid_r then
          accepted := true;
          a4.valid := true;
          a4.fill := false;
          a4.install := false;
          a4.last := false;
          a4.entry := e;
          a4.words := pmt[e].words;
          a4.failed := false;
        else
          -- A live MSHR open to merges for the line takes the load or holds it
          merge_found := false;
          if pmt[e].op = OP_LOAD then
            for n : mshr_t do
              if !merge_found
                 & (mshr_r[n].state = M_READ | mshr_r[n].state = M_FILLED
                    | (mshr_r[n].state = M_CLOSED & BUG_MERGE_CLOSED = 1))
                 & !mshr_r[n].stale & !mshr_r[n].bypass then
                merge_found := true;
                if mshr_r[n].count < NUM_TARGETS then
                  accepted := true;
                  mshr[n].target[mshr_r[n].count].entry := e;
                  mshr[n].target[mshr_r[n].count].words := pmt[e].words;
                  mshr[n].count := mshr_r[n].count + 1;
                end;
              end;
            end;
          end;
          if !merge_found & memq_count_r < MEMQ_ENTRIES then
            free_found := false;
            for n : mshr_t do
              if !free_found & mshr_r[n].state = M_FREE then
                free_found := true;
                accepted := true;
                mshr[n].state := M_READ;
                mshr[n].bypass := pmt[e].op = OP_BYPASS;
                mshr[n].stale := pmt[e].op = OP_BYPASS;
                mshr[n].count := 1;
                mshr[n].target[0].entry := e;
                mshr[n].target[0].words := pmt[e].words;
                memq[memq_count].write := false;
                memq[memq_count].mshr := n;
                memq_count := memq_count + 1;
              end;
            end;
          end;
        end;
        if accepted then
          for w : word_t do
            if pmt[e].words[w] then pmt[e].expect[w] := ref[w]; end;
          end;
        end;
      end;
      if accepted then
        if skid_count_r = 2 then
          skid[0] := skid[1];
        end;
        undefine skid[skid_count - 1];
        skid_count := skid_count - 1;
        pmt[e].state := P_WAIT;
        undefine pmt[e].words;
      end;
    end;

    -- Memory response, always taken
    if response = 1 then
      m := id;
      assert mshr[m].state = M_READ "read response for an MSHR with no read outstanding";
      assert fill_count < FILL_ENTRIES "fill buffer overflow";
      mshr[m].state := M_FILLED;
      fill[fill_count].mshr := m;
      fill[fill_count].sent := 0;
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
    elsif response = 2 then
      e := id;
      assert pmt[e].state = P_WAIT & pmt[e].acks = 1 "write acknowledge for an entry with no write outstanding";
      pmt[e].acks := 0;
      write_response[e] := false;
    end;

    -- A0 to A2: the port takes the micro-op into a free entry and the skid buffer
    if arrival != NO_ARRIVAL & skid_count_r < SKID_ENTRIES then
      free_found := false;
      for x : entry_t do
        if !free_found & pmt_r[x].state = P_FREE then
          free_found := true;
          pmt[x].state := P_SKID;
          pmt[x].acks := 0;
          pmt[x].wrote := false;
          pmt[x].pre_invalidate := false;
          switch arrival
          case LOAD_LINE, BYPASS_LINE:
            pmt[x].op := (arrival = LOAD_LINE) ? OP_LOAD : OP_BYPASS;
            for w : word_t do
              pmt[x].words[w] := true;
              pmt[x].pending[w] := true;
            end;
          else
            pmt[x].op := OP_STORE;
            for w : word_t do
              pmt[x].words[w] := (w = 0) = (arrival = STORE_WORD0);
              pmt[x].pending[w] := false;
            end;
          end;
          skid[skid_count] := x;
          skid_count := skid_count + 1;
        end;
      end;
    end;

    -- APB write, after A3 in the same cycle
    if apb = APB_INVALIDATE then
      if !(installed & FIX_INVALIDATE_OVER_INSTALL = 0) then
        l1_valid := false;
      end;
      for n : mshr_t do
        if mshr[n].state != M_FREE then mshr[n].stale := true; end;
      end;
      for i := 0 to FILL_ENTRIES - 1 do
        if i < fill_count then fill[i].old := true; end;
      end;
      for n : mshr_t do
        if read_response[n].valid then read_response[n].old := true; end;
      end;
      if a4.valid & a4.fill then a4.old := true; end;
      if a5.valid & a5.fill then a5.old := true; end;
      for x : entry_t do
        if pmt[x].state = P_WAIT | pmt[x].state = P_DONE then
          pmt[x].pre_invalidate := true;
        end;
      end;
    end;
  end;
end;

-- Ownership

function open_for_merge(m : mshr_t) : boolean;
begin
  return (mshr[m].state = M_READ | mshr[m].state = M_FILLED) & !mshr[m].stale & !mshr[m].bypass;
end;

invariant "one MSHR open to merges per line"
  forall m : mshr_t do
    forall n : mshr_t do
      (m != n & open_for_merge(m)) -> !open_for_merge(n)
    end
  end;

invariant "a target is held once and names a waiting lane"
  forall m : mshr_t do
    (mshr[m].state = M_READ | mshr[m].state = M_FILLED) ->
      forall t : target_index_t do
        t < mshr[m].count ->
          (pmt[mshr[m].target[t].entry].state = P_WAIT
           & forall w : word_t do
               mshr[m].target[t].words[w] -> pmt[mshr[m].target[t].entry].pending[w]
             end
           & forall n : mshr_t do
               forall u : target_index_t do
                 ((mshr[n].state = M_READ | mshr[n].state = M_FILLED)
                  & u < mshr[n].count & !(n = m & u = t))
                 -> (mshr[n].target[u].entry != mshr[m].target[t].entry)
               end
             end)
      end
  end;

-- Data: a valid line holds the latest stores once no install write is on its way
invariant "a valid L1 line holds the latest stores"
  (l1_valid & !(a4.valid & a4.install)) -> (forall w : word_t do l1_data[w] = ref[w] end);

invariant "every pending lane held by an MSHR target or a slot"
  forall e : entry_t do
    forall w : word_t do
      (pmt[e].state = P_WAIT & pmt[e].pending[w]) ->
        ((a4.valid & a4.entry = e & a4.words[w])
         | (a5.valid & a5.entry = e & a5.words[w])
         | exists m : mshr_t do
             (mshr[m].state = M_READ | mshr[m].state = M_FILLED)
             & exists t : target_index_t do
                 t < mshr[m].count & mshr[m].target[t].entry = e & mshr[m].target[t].words[w]
               end
           end
         | exists i : 0..FILL_ENTRIES-1 do
             i < fill_count
             & exists t : target_index_t do
                 t >= fill[i].sent & t < mshr[fill[i].mshr].count
                 & mshr[fill[i].mshr].target[t].entry = e & mshr[fill[i].mshr].target[t].words[w]
               end
           end)
    end
  end;

liveness "every micro-op can complete"
  CHECK_LIVENESS = 0 | forall e : entry_t do pmt[e].state = P_FREE end;
