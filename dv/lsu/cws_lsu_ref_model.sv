// Transaction-level reference model of the load-store unit

package cws_lsu_ref_model_pkg;
  import cws_pkg::*;
  import cws_lsu_pkg::*;

  typedef logic [DATA_W-1:0] word_t;
  typedef logic [NUM_LANES-1:0] lanes_t;
  typedef logic [LINE_ADDR_W-1:0] line_t;
  typedef logic [LINE_BYTES-1:0] line_mask_t;
  typedef logic [LINE_BITS-1:0] line_data_t;

  localparam int NUM_CAUSES = 6;

  // Global memory never written, by word address
  function automatic word_t lsu_mem_init(word_t word_addr);
    return (word_addr * 32'h9E37_79B1) ^ 32'hC2B2_AE35;
  endfunction

  function automatic int size_bytes(lsu_size_e size);
    case (size)
      SIZE_8:  return 1;
      SIZE_16: return 2;
      default: return 4;
    endcase
  endfunction

  // Zero or sign extension of a loaded value
  function automatic word_t extend(word_t raw, lsu_size_e size, logic sign);
    case (size)
      SIZE_8:  return sign ? word_t'(signed'(raw[7:0])) : word_t'(raw[7:0]);
      SIZE_16: return sign ? word_t'(signed'(raw[15:0])) : word_t'(raw[15:0]);
      default: return raw;
    endcase
  endfunction

  function automatic line_t line_of(word_t addr);
    return line_t'(addr >> LINE_OFFSET_W);
  endfunction

  function automatic int shared_bank(word_t addr);
    return int'(addr[2+:SHARED_BANK_W]);
  endfunction

  function automatic int shared_row(word_t addr);
    return int'(addr >> (2 + SHARED_BANK_W));
  endfunction

  // Lines that the memory side answers with an error
  class cws_lsu_mem_faults;
    bit read_error [line_t];
    bit write_error[line_t];

    function void clear();
      read_error.delete();
      write_error.delete();
    endfunction
  endclass

  // One allowed value of the first-error record of a micro-op
  typedef struct {
    lsu_err_e cause;
    int       lane;
    word_t    addr;
  } err_rec_t;

  // One line write that a store must send, with the byte values it carries,
  // and its place in the request order: the micro-op and its line access
  typedef struct {
    line_t       line;
    line_mask_t  byte_en;
    line_data_t  data;
    int unsigned seq;
    int          index;
  } line_write_t;

  // One byte that a store changes, kept for the reset check
  typedef struct {
    int unsigned seq;
    word_t       addr;
    logic [7:0]  old_value;
    logic [7:0]  new_value;
  } byte_change_t;

  // Accepted micro-op and its expected result
  class cws_lsu_ref_uop;
    int unsigned                  seq;
    longint                       accept_cycle;
    disp_t                        disp;
    lsu_op_t                      op;
    word_t                        addr          [NUM_LANES];
    word_t                        store_data    [NUM_LANES];
    lanes_t                       access;
    lanes_t                       faulted;
    lanes_t                       misaligned;
    lanes_t                       out_of_range;
    word_t                        data          [NUM_LANES];
    lanes_t                       known;
    bit                           has_error;
    logic        [NUM_CAUSES-1:0] causes;
    err_rec_t                     first         [        $];
    line_t                        lines         [        $];
    int                           shared_degree;
    line_write_t                  writes        [        $];
    lanes_t                       error_lanes;

    function bit is_global();
      return op.valid && !op.shared;
    endfunction

    function bit is_load();
      return op.valid && !op.store;
    endfunction

    function string describe();
      return $sformatf(
          "warp %0d pc %0d opcode %02h mask %08h dst %0d/%0d",
          disp.warp,
          disp.pc,
          disp.opcode,
          disp.mask,
          disp.dst_en,
          disp.dst
      );
    endfunction
  endclass

  // The unit as one flat memory
  // Every micro-op is performed whole at its acceptance, in acceptance
  // order, because accesses pass the unit's tag stage in that order and the
  // memory side keeps the order of the requests to one line.
  class cws_lsu_ref;
    word_t                   gmem             [word_t];
    logic              [7:0] smem             [word_t];
    cws_lsu_mem_faults       faults;
    cws_lsu_ref_uop          inflight         [     $];
    line_write_t             expected_writes  [     $];
    byte_change_t            changes          [     $];
    int unsigned             seq;

    // Counters as the unit should count them
    bit                      counters_enabled;
    longint                  uops;
    longint                  line_accesses;
    longint                  load_lines;
    longint                  shared_replay;

    function new(cws_lsu_mem_faults f);
      faults = f;
      seq = 0;
      reset();
    endfunction

    // Reset drops the work in flight and leaves shared memory undefined.
    // Global memory stays, and the testbench reconciles the bytes of stores
    // in flight with the memory side.
    function void reset();
      inflight.delete();
      expected_writes.delete();
      changes.delete();
      smem.delete();
      counters_enabled = 1'b1;
      clear_counters();
    endfunction

    function void clear_counters();
      uops = 0;
      line_accesses = 0;
      load_lines = 0;
      shared_replay = 0;
    endfunction

    // Global memory bytes
    function word_t gword(word_t word_addr);
      if (gmem.exists(word_addr)) return gmem[word_addr];
      return lsu_mem_init(word_addr);
    endfunction

    function logic [7:0] gbyte(word_t addr);
      word_t value = gword(addr >> 2);
      return value[8*addr[1:0]+:8];
    endfunction

    function void gbyte_set(word_t addr, logic [7:0] b);
      word_t value = gword(addr >> 2);
      value[8*addr[1:0]+:8] = b;
      gmem[addr>>2] = value;
    endfunction

    // Shared bytes are known only once written since reset
    function bit sbyte_known(word_t addr);
      return smem.exists(addr);
    endfunction

    // Conflict degree of a shared access: the most distinct words in one bank
    function int degree(lanes_t lanes, word_t addr[NUM_LANES]);
      int most = 0;
      for (int b = 0; b < SHARED_BANKS; b++) begin
        bit rows[int];
        for (int l = 0; l < NUM_LANES; l++)
        if (lanes[l] && shared_bank(addr[l]) == b) rows[shared_row(addr[l])] = 1'b1;
        if (rows.size() > most) most = rows.size();
      end
      return most;
    endfunction

    // Lane checks, decided at acceptance
    function void check_lanes(cws_lsu_ref_uop u);
      int bytes = size_bytes(u.op.size);
      u.faulted = '0;
      u.misaligned = '0;
      u.out_of_range = '0;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (!u.disp.mask[l]) continue;
        if (!u.op.valid) u.faulted[l] = 1'b1;
        else begin
          u.misaligned[l] = (u.addr[l] % bytes) != 0;
          u.out_of_range[l] = u.op.shared && (u.addr[l] >= word_t'(SHARED_BYTES));
          u.faulted[l] = u.misaligned[l] || u.out_of_range[l];
        end
      end
      u.access = u.disp.mask & ~u.faulted;
    endfunction

    // Record of a lane fault: the lowest faulted lane, with the cause of
    // highest priority (unknown opcode, then range, then alignment). An
    // unknown opcode with an empty mask records lane 0.
    function void lane_fault_record(cws_lsu_ref_uop u);
      err_rec_t r;
      if (!u.op.valid && u.disp.mask == '0) begin
        r.cause = LSU_ERR_OPCODE;
        r.lane  = 0;
        r.addr  = u.addr[0];
        u.first.push_back(r);
        return;
      end
      for (int l = 0; l < NUM_LANES; l++) begin
        if (!u.faulted[l]) continue;
        r.lane = l;
        r.addr = u.addr[l];
        if (!u.op.valid) r.cause = LSU_ERR_OPCODE;
        else if (u.out_of_range[l]) r.cause = LSU_ERR_RANGE;
        else r.cause = LSU_ERR_MISALIGNED;
        u.first.push_back(r);
        return;
      end
    endfunction

    // Global access, line by line in the order of each line's lowest lane
    function void global_access(cws_lsu_ref_uop u, bit have_fault);
      lanes_t left = u.access;
      int bytes = size_bytes(u.op.size);
      bit write_failed = 1'b0;
      err_rec_t r;
      while (left != '0) begin
        int first_lane = 0;
        line_t line;
        lanes_t on_line = '0;
        bit read_fail, write_fail;
        while (!left[first_lane]) first_lane++;
        line = line_of(u.addr[first_lane]);
        for (int l = 0; l < NUM_LANES; l++)
        if (left[l] && line_of(u.addr[l]) == line) on_line[l] = 1'b1;
        left &= ~on_line;
        u.lines.push_back(line);
        read_fail  = !u.op.store && faults.read_error.exists(line);
        write_fail = u.op.store && faults.write_error.exists(line);

        if (!u.op.store) begin
          for (int l = 0; l < NUM_LANES; l++) begin
            word_t raw = '0;
            if (!on_line[l]) continue;
            if (read_fail) begin
              u.error_lanes[l] = 1'b1;
              u.data[l] = '0;
              continue;
            end
            for (int k = 0; k < bytes; k++) raw[8*k+:8] = gbyte(u.addr[l] + word_t'(k));
            u.data[l] = extend(raw, u.op.size, u.op.sign);
          end
        end else begin
          line_write_t w;
          w.line = line;
          w.byte_en = '0;
          w.data = '0;
          w.seq = u.seq;
          w.index = u.lines.size() - 1;
          // A higher lane writes over a lower one on the same byte
          for (int l = 0; l < NUM_LANES; l++) begin
            if (!on_line[l]) continue;
            for (int k = 0; k < bytes; k++) begin
              int offset = int'(u.addr[l][LINE_OFFSET_W-1:0]) + k;
              w.byte_en[offset]   = 1'b1;
              w.data[8*offset+:8] = u.store_data[l][8*k+:8];
            end
          end
          u.writes.push_back(w);
          expected_writes.push_back(w);
          if (write_fail) begin
            for (int l = 0; l < NUM_LANES; l++) if (on_line[l]) u.error_lanes[l] = 1'b1;
          end else begin
            for (int b = 0; b < LINE_BYTES; b++) begin
              if (w.byte_en[b]) begin
                byte_change_t c;
                c.seq = u.seq;
                c.addr = (word_t'(line) << LINE_OFFSET_W) + word_t'(b);
                c.old_value = gbyte(c.addr);
                c.new_value = w.data[8*b+:8];
                changes.push_back(c);
                gbyte_set(c.addr, c.new_value);
              end
            end
          end
        end

        // A failed read is the first error only without a lane fault, and
        // which failed line comes first depends on the answer order
        if (read_fail && !have_fault) begin
          r.cause = LSU_ERR_MEM_READ;
          r.lane  = first_lane;
          r.addr  = word_t'(line) << LINE_OFFSET_W;
          u.first.push_back(r);
        end
        write_failed |= write_fail;
      end

      // A failed write does not say which line failed, so the record names
      // the micro-op's first line write
      if (write_failed && !have_fault) begin
        int lane = 0;
        while (!u.access[lane]) lane++;
        r.cause = LSU_ERR_MEM_WRITE;
        r.lane  = lane;
        r.addr  = word_t'(u.lines[0]) << LINE_OFFSET_W;
        u.first.push_back(r);
      end
    endfunction

    // Shared access, performed whole since no other micro-op comes between
    // its replays
    function void shared_access(cws_lsu_ref_uop u);
      int bytes = size_bytes(u.op.size);
      u.shared_degree = degree(u.access, u.addr);
      for (int l = 0; l < NUM_LANES; l++) begin
        word_t raw = '0;
        bit all_known = 1'b1;
        if (!u.access[l] || u.op.store) continue;
        for (int k = 0; k < bytes; k++) begin
          word_t a = u.addr[l] + word_t'(k);
          if (smem.exists(a)) raw[8*k+:8] = smem[a];
          else all_known = 1'b0;
        end
        u.data[l]  = extend(raw, u.op.size, u.op.sign);
        u.known[l] = all_known;
      end
      if (u.op.store) begin
        for (int l = 0; l < NUM_LANES; l++) begin
          if (!u.access[l]) continue;
          for (int k = 0; k < bytes; k++) smem[u.addr[l]+word_t'(k)] = u.store_data[l][8*k+:8];
        end
      end
    endfunction

    // Acceptance of one micro-op at the request port
    function cws_lsu_ref_uop accept(disp_t d, operands_t ops, longint cycle);
      cws_lsu_ref_uop u = new();
      bit have_fault;
      u.seq = seq++;
      u.accept_cycle = cycle;
      u.disp = d;
      u.op = lsu_decode(d.opcode);
      for (int l = 0; l < NUM_LANES; l++) begin
        u.addr[l] = ops[0][l] + d.imm;
        u.store_data[l] = ops[1][l];
        u.data[l] = '0;
      end
      u.known = '1;
      u.error_lanes = '0;
      u.shared_degree = 0;
      check_lanes(u);
      have_fault = u.faulted != '0 || !u.op.valid;
      if (have_fault) lane_fault_record(u);

      if (u.op.valid && u.op.shared) shared_access(u);
      else if (u.op.valid) global_access(u, have_fault);

      u.has_error = u.first.size() > 0;
      u.causes = '0;
      foreach (u.first[i]) u.causes[u.first[i].cause] = 1'b1;

      if (counters_enabled) begin
        uops++;
        if (u.is_global()) begin
          line_accesses += longint'(u.lines.size());
          if (!u.op.store) load_lines += longint'(u.lines.size());
        end
        if (u.shared_degree > 1) shared_replay += longint'(u.shared_degree - 1);
      end
      inflight.push_back(u);
      return u;
    endfunction

    // The micro-op that a result header names, the oldest one that matches
    function cws_lsu_ref_uop match(vres_t r);
      foreach (inflight[i]) begin
        disp_t d = inflight[i].disp;
        if (d.warp == r.warp && d.dst_en == r.dst_en && d.dst == r.dst && d.mask == r.mask) begin
          cws_lsu_ref_uop u = inflight[i];
          inflight.delete(i);
          trim_changes();
          return u;
        end
      end
      return null;
    endfunction

    // Check of one result row; an empty string means it matches
    function string check_data(cws_lsu_ref_uop u, row_data_t row);
      for (int l = 0; l < NUM_LANES; l++) begin
        if (u.known[l] && row[l] !== u.data[l])
          return $sformatf(
              "result: %s lane %0d address %08h is %08h, expected %08h%s",
              u.describe(),
              l,
              u.addr[l],
              row[l],
              u.data[l],
              !u.disp.mask[l] ? " (lane outside the mask)" :
                  u.faulted[l] ? " (faulted lane)" :
                  u.error_lanes[l] ? " (memory read error)" : ""
          );
      end
      return "";
    endfunction

    function bit busy();
      return inflight.size() > 0;
    endfunction

    // Byte changes older than every micro-op in flight are settled
    function void trim_changes();
      int unsigned oldest = seq;
      foreach (inflight[i]) if (inflight[i].seq < oldest) oldest = inflight[i].seq;
      while (changes.size() > 0 && changes[0].seq < oldest) void'(changes.pop_front());
    endfunction

    // Values a byte may hold at a reset. The memory side performs writes in
    // acceptance order and a store completes only once its writes are
    // acknowledged, so the byte holds its value after some prefix of the
    // stores that ends at or after the last completed one.
    function void allowed_at_reset(ref logic [7:0] allowed[word_t][$]);
      foreach (changes[k]) begin
        byte_change_t c = changes[k];
        bit completed = 1'b1;
        foreach (inflight[i]) if (inflight[i].seq == c.seq) completed = 1'b0;
        if (!allowed.exists(c.addr)) allowed[c.addr].push_back(c.old_value);
        if (completed) allowed[c.addr].delete();
        allowed[c.addr].push_back(c.new_value);
      end
    endfunction
  endclass

endpackage
