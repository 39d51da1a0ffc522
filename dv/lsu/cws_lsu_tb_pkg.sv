// Testbench models of the load-store unit: random numbers and the memory side

package cws_lsu_tb_pkg;
  import cws_pkg::*;
  import cws_lsu_pkg::*;
  import cws_lsu_ref_model_pkg::*;

  // Random numbers
  // Each model draws from its own xorshift generator, so both simulators
  // see the same stream for one seed.
  class cws_lsu_rng;
    logic [63:0] state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
      void'(next());
    endfunction

    function logic [31:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[63:32] ^ state[31:0];
    endfunction

    // Uniform in lo..hi
    function int range(int lo, int hi);
      if (hi <= lo) return lo;
      return lo + int'(next() % (hi - lo + 1));
    endfunction

    function bit percent(int p);
      return int'(next() % 100) < p;
    endfunction
  endclass

  // Micro-op waiting to be offered at the request port
  // dst and pc are filled in when the micro-op goes on the port. Nothing is
  // offered before cycle not_before.
  typedef struct {
    disp_t     disp;
    operands_t ops;
    int        gap;
    longint    not_before;
  } req_item_t;

  // Memory response waiting to be sent
  typedef struct {
    mem_resp_t resp;
    line_t     line;
    longint    due;
  } pending_resp_t;

  // Memory side
  // Performs every request when it takes it, so requests to one line are
  // performed in the order taken, and answers after a random latency in any
  // order. Lines listed in the fault set are answered with an error, and a
  // write answered with an error is not performed.
  class cws_lsu_mem;
    word_t             mem              [word_t];
    cws_lsu_mem_faults faults;
    cws_lsu_rng        rng;
    string             errors           [     $];

    // Knobs
    int                req_ready_pct;
    int                resp_valid_pct;
    int                lat_min;
    int                lat_max;
    bit                hold_reads;
    bit                hold_writes;
    int                read_budget;
    longint            release_at;
    longint            stall_until;

    // State
    pending_resp_t     pending          [     $];
    bit                presenting;
    pending_resp_t     present;
    bit                read_busy[int];
    int                write_count[int];
    int unsigned       write_owner[int];
    int                reads;
    int                writes;
    int                reads_out;
    int                max_reads_out;
    int                responses;
    int                read_errors;
    int                write_errors;
    longint            last_resp_cycle;
    line_t             read_log         [     $];
    longint            write_log        [     $];
    longint            read_cycles      [     $];

    // Drive values of the next cycle
    bit                drive_req_ready;
    bit                drive_resp_valid;
    mem_resp_t         drive_resp;

    function new(cws_lsu_mem_faults f, longint unsigned seed);
      faults = f;
      rng = new(seed);
      req_ready_pct = 100;
      resp_valid_pct = 100;
      lat_min = 1;
      lat_max = 1;
      hold_reads = 0;
      hold_writes = 0;
      read_budget = 0;
      release_at = 0;
      stall_until = 0;
      reset();
    endfunction

    // A reset of the unit drops every answer still owed, so none reaches
    // the unit after it. Memory contents stay.
    function void reset();
      pending.delete();
      presenting = 0;
      read_busy.delete();
      write_count.delete();
      write_owner.delete();
      reads_out = 0;
      drive_req_ready = 0;
      drive_resp_valid = 0;
      drive_resp = '0;
      last_resp_cycle = -1;
    endfunction

    function bit idle();
      return pending.size() == 0 && !presenting;
    endfunction

    // Contents of a word never written; a testbench with its own memory
    // image overrides this
    virtual function word_t init_word(word_t word_addr);
      return lsu_mem_init(word_addr);
    endfunction

    function word_t word(word_t word_addr);
      if (mem.exists(word_addr)) return mem[word_addr];
      return init_word(word_addr);
    endfunction

    function logic [7:0] mem_byte(word_t addr);
      word_t value = word(addr >> 2);
      return value[8*addr[1:0]+:8];
    endfunction

    function void set_byte(word_t addr, logic [7:0] b);
      word_t value = word(addr >> 2);
      value[8*addr[1:0]+:8] = b;
      mem[addr>>2] = value;
    endfunction

    // A request taken at the clock edge. owner is the sequence number of
    // the store micro-op that a write belongs to.
    function void take(longint cycle, mem_req_t req, int unsigned owner);
      pending_resp_t p;
      int id = int'(req.id);
      word_t base = word_t'(req.line) << LINE_OFFSET_W;
      p.line = line_t'(req.line);
      p.resp = '0;
      p.resp.write = req.write;
      p.resp.id = req.id;
      p.due = cycle + longint'(rng.range(lat_min, lat_max));
      if (req.write) begin
        writes++;
        if (id >= PMT_ENTRIES) errors.push_back($sformatf("memory: write id %0d out of range", id));
        // Writes of one micro-op share its id, and another micro-op takes
        // the id only once every acknowledge of the first has been taken
        if (write_count.exists(id) && write_owner[id] != owner)
          errors.push_back(
              $sformatf("memory: write id %0d taken by a second store with acknowledges owed", id));
        if (req.byte_en == '0)
          errors.push_back($sformatf("memory: write to line %0h enables no byte", req.line));
        write_log.push_back(cycle);
        write_count[id] = write_count.exists(id) ? write_count[id] + 1 : 1;
        write_owner[id] = owner;
        p.resp.error = faults.write_error.exists(p.line);
        if (p.resp.error) write_errors++;
        else
          for (int b = 0; b < LINE_BYTES; b++)
          if (req.byte_en[b]) set_byte(base + word_t'(b), req.data[8*b+:8]);
      end else begin
        reads++;
        if (id >= NUM_MSHRS) errors.push_back($sformatf("memory: read id %0d out of range", id));
        if (read_busy.exists(id))
          errors.push_back($sformatf("memory: read id %0d reused before its answer", id));
        read_busy[id] = 1;
        reads_out++;
        if (reads_out > max_reads_out) max_reads_out = reads_out;
        read_log.push_back(p.line);
        read_cycles.push_back(cycle);
        p.resp.error = faults.read_error.exists(p.line);
        if (p.resp.error) read_errors++;
        // An erroneous read carries noise, which the unit must not return
        for (int b = 0; b < LINE_BYTES; b++)
        p.resp.data[8*b+:8] = p.resp.error ? 8'(rng.next()) : mem_byte(base + word_t'(b));
      end
      pending.push_back(p);
    endfunction

    // The response on the port was taken at the clock edge. A write
    // acknowledge gives back the sequence number of its store.
    function int resp_taken(longint cycle);
      int id = int'(present.resp.id);
      int owner = -1;
      if (present.resp.write) begin
        owner = int'(write_owner[id]);
        write_count[id]--;
        if (write_count[id] == 0) write_count.delete(id);
      end else begin
        read_busy.delete(id);
        reads_out--;
      end
      responses++;
      last_resp_cycle = cycle;
      presenting = 0;
      return owner;
    endfunction

    // While reads are held, read_budget of them may still go
    function bit held(pending_resp_t p, longint cycle);
      if (cycle < release_at) return 1;
      if (p.resp.write) return hold_writes;
      return hold_reads && read_budget == 0;
    endfunction

    // Drive values for the next cycle, chosen at the falling edge
    function void tick(longint cycle);
      if (!presenting && rng.percent(resp_valid_pct)) begin
        int ready[$];
        foreach (pending[i])
        if (pending[i].due <= cycle && !held(pending[i], cycle)) ready.push_back(i);
        if (ready.size() > 0) begin
          int pick = ready[rng.range(0, ready.size()-1)];
          present = pending[pick];
          pending.delete(pick);
          presenting = 1;
          if (!present.resp.write && hold_reads && read_budget > 0) read_budget--;
        end
      end
      drive_resp_valid = presenting;
      drive_resp = presenting ? present.resp : '0;
      drive_req_ready = cycle >= stall_until && rng.percent(req_ready_pct);
    endfunction
  endclass

endpackage
