// Cycle model of the load-store unit's L1, MSHRs and fill buffer, for the unit testbench

package cws_l1_ref_pkg;
  import cws_pkg::*;
  import cws_lsu_pkg::*;

  typedef logic [LINE_BITS-1:0] line_data_t;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;

  // Inputs of one cycle
  typedef struct {
    bit                       l1_enable;
    bit                       invalidate;
    bit                       access_valid;
    lsu_line_access_t access;
    bit                       memq_room;
    bit                       fill_valid;
    int                       fill_mshr;
    bit                       fill_error;
    line_data_t               fill_data;
  } inputs_t;

  // Outputs of one cycle, as the unit must drive them
  typedef struct {
    bit               access_ready;
    bit               memq_push;
    mem_req_t         memq_req;
    bit               fill_room;
    bit               pass_valid;
    lsu_pass_t        pass;
    bit               line_valid;
    lsu_line_result_t line;
    line_data_t       line_data;
    bit               event_line_access;
    bit               event_hit;
    bit               event_miss;
    bit               event_merge;
    bit               event_mshr_full;
    bit               event_mem_stall;
  } outputs_t;

  // What A3 did in the cycle, for the testbench's cover points
  typedef enum int {
    A3_IDLE,
    A3_FILL,
    A3_HIT,
    A3_MERGE,
    A3_MISS,
    A3_BYPASS,
    A3_STORE,
    A3_WAIT_MSHR,
    A3_WAIT_TARGET,
    A3_WAIT_MEMQ,
    A3_WAIT_FILL
  } a3_action_e;

  typedef struct {
    a3_action_e action;
    bit         installed;
    bit         replaced_copy;
    bit         evicted;
    bit         fill_dropped;
    bit         store_invalidated;
    bit         store_staled;
    bit         closed_line_reread;
    bit         invalidate_over_install;
  } a3_info_t;

  class cws_l1_model;
    // L1 arrays, indexed by set and way
    bit          valid      [  L1_SETS] [     L1_WAYS];
    line_addr_t  line_of    [  L1_SETS] [     L1_WAYS];
    line_data_t  array      [  L1_SETS] [     L1_WAYS];
    // Tree pseudo-LRU, one node per inner node of a heap-ordered tree
    // (node 1 is the root, node n has children 2n and 2n+1). A node of 0
    // sends the victim search to its lower half.
    bit          plru_node  [  L1_SETS] [     L1_WAYS];

    // MSHRs
    bit          mshr_live  [NUM_MSHRS];
    bit          mshr_stale [NUM_MSHRS];
    bit          mshr_bypass[NUM_MSHRS];
    bit          mshr_closed[NUM_MSHRS];
    line_addr_t  mshr_line  [NUM_MSHRS];
    int          mshr_count [NUM_MSHRS];
    lsu_target_t mshr_target[NUM_MSHRS] [MSHR_TARGETS];

    // Fill buffer, oldest first
    int          fill_mshr  [        $];
    bit          fill_error [        $];
    line_data_t  fill_data  [        $];
    int          fill_sent;

    // A4 and A5 slots
    typedef struct {
      bit               valid;
      bit               fill;
      bit               install;
      bit               last_target;
      int               mshr;
      int               set;
      int               way;
      lsu_line_result_t result;
      line_data_t       data;
    } slot_t;

    slot_t a4;
    slot_t a5;

    a3_info_t info;

    function new();
      reset();
    endfunction

    function void reset();
      for (int s = 0; s < L1_SETS; s++) begin
        for (int w = 0; w < L1_WAYS; w++) begin
          valid[s][w] = 0;
          plru_node[s][w] = 0;
        end
      end
      for (int m = 0; m < NUM_MSHRS; m++) begin
        mshr_live[m]  = 0;
        mshr_count[m] = 0;
      end
      fill_mshr.delete();
      fill_error.delete();
      fill_data.delete();
      fill_sent = 0;
      a4.valid  = 0;
      a5.valid  = 0;
    endfunction

    static function int set_of(line_addr_t line);
      return int'(line[$clog2(L1_SETS)-1:0]);
    endfunction

    function int find_way(line_addr_t line);
      int s = set_of(line);
      for (int w = 0; w < L1_WAYS; w++) begin
        if (valid[s][w] && (line_of[s][w] == line)) return w;
      end
      return -1;
    endfunction

    function int plru_victim(int s);
      int node = 1;
      while (node < L1_WAYS) begin
        node = 2 * node + int'(plru_node[s][node]);
      end
      return node - L1_WAYS;
    endfunction

    function void plru_touch(int s, int way);
      int node = way + L1_WAYS;
      while (node > 1) begin
        // Point the parent away from the half just used
        plru_node[s][node/2] = !node[0];
        node = node / 2;
      end
    endfunction

    // The one MSHR of the line open to merges, or -1
    function int open_mshr(line_addr_t line);
      int found = -1;
      for (int m = 0; m < NUM_MSHRS; m++) begin
        if (mshr_live[m] && !mshr_stale[m] && !mshr_bypass[m] && !mshr_closed[m]
            && (mshr_line[m] == line)) begin
          if (found >= 0) $error("l1 model: MSHRs %0d and %0d both open for one line", found, m);
          found = m;
        end
      end
      return found;
    endfunction

    function int free_mshr();
      for (int m = 0; m < NUM_MSHRS; m++) begin
        if (!mshr_live[m]) return m;
      end
      return -1;
    endfunction

    // One clock cycle: outputs from the state at its start and the inputs,
    // then the state after the edge
    function void cycle(input inputs_t in, output outputs_t out);
      slot_t a4_next;
      int free_at_a5;

      out = '{default: 0};
      info = '{action: A3_IDLE, default: 0};
      a4_next.valid = 0;
      free_at_a5 = -1;

      out.fill_room = (fill_mshr.size() < FILL_ENTRIES);

      // A5
      if (a5.valid) begin
        out.line_valid = 1;
        out.line = a5.result;
        out.line_data = a5.data;
        if (a5.fill && a5.last_target) free_at_a5 = a5.mshr;
      end

      // A3
      if (fill_mshr.size() > 0) begin
        int m = fill_mshr[0];
        info.action = A3_FILL;
        if (in.access_valid) info.action = A3_WAIT_FILL;
        a4_next.valid = 1;
        a4_next.fill = 1;
        a4_next.mshr = m;
        a4_next.result.entry = mshr_target[m][fill_sent].entry;
        a4_next.result.lanes = mshr_target[m][fill_sent].lanes;
        a4_next.result.error = fill_error[0];
        a4_next.result.line = mshr_line[m];
        a4_next.data = fill_data[0];
        a4_next.last_target = (fill_sent == mshr_count[m] - 1);
        if (fill_sent == 0) begin
          int s = set_of(mshr_line[m]);
          int way;
          mshr_closed[m] = 1;
          if (!mshr_stale[m] && !mshr_bypass[m] && !fill_error[0] && in.l1_enable) begin
            way = find_way(mshr_line[m]);
            if (way >= 0) begin
              info.replaced_copy = 1;
            end else begin
              for (int w = L1_WAYS - 1; w >= 0; w--) begin
                if (!valid[s][w]) way = w;
              end
              if (way < 0) begin
                way = plru_victim(s);
                info.evicted = 1;
              end
            end
            valid[s][way] = 1;
            line_of[s][way] = mshr_line[m];
            a4_next.install = 1;
            a4_next.set = s;
            a4_next.way = way;
            info.installed = 1;
            info.invalidate_over_install = in.invalidate;
          end else begin
            info.fill_dropped = 1;
          end
        end
        if (a4_next.last_target) begin
          void'(fill_mshr.pop_front());
          void'(fill_error.pop_front());
          void'(fill_data.pop_front());
          fill_sent = 0;
        end else begin
          fill_sent++;
        end
      end else if (in.access_valid) begin
        lsu_line_access_t acc = in.access;
        int s = set_of(acc.line);
        int way = find_way(acc.line);
        bit accepted = 0;
        if (acc.op.store) begin
          if (!in.memq_room) begin
            info.action = A3_WAIT_MEMQ;
            out.event_mem_stall = 1;
          end else begin
            info.action = A3_STORE;
            accepted = 1;
            out.memq_push = 1;
            out.memq_req.write = 1;
            out.memq_req.id = MEM_ID_W'(acc.entry);
            out.memq_req.line = acc.line;
            out.memq_req.byte_en = acc.byte_en;
            out.memq_req.data = acc.data;
            if (way >= 0) begin
              valid[s][way] = 0;
              info.store_invalidated = 1;
            end
            for (int m = 0; m < NUM_MSHRS; m++) begin
              if (mshr_live[m] && (mshr_line[m] == acc.line)) begin
                if (!mshr_stale[m] && !mshr_closed[m]) info.store_staled = 1;
                mshr_stale[m] = 1;
              end
            end
          end
        end else if (!acc.op.bypass && in.l1_enable && (way >= 0)) begin
          info.action = A3_HIT;
          accepted = 1;
          out.event_hit = 1;
          a4_next.valid = 1;
          a4_next.fill = 0;
          a4_next.set = s;
          a4_next.way = way;
          a4_next.result.entry = acc.entry;
          a4_next.result.lanes = acc.lanes;
          a4_next.result.error = 0;
          a4_next.result.line = acc.line;
        end else begin
          int open = acc.op.bypass ? -1 : open_mshr(acc.line);
          int free = free_mshr();
          if (open >= 0) begin
            if (mshr_count[open] < MSHR_TARGETS) begin
              info.action = A3_MERGE;
              accepted = 1;
              out.event_merge = 1;
              mshr_target[open][mshr_count[open]].entry = acc.entry;
              mshr_target[open][mshr_count[open]].lanes = acc.lanes;
              mshr_count[open]++;
            end else begin
              info.action = A3_WAIT_TARGET;
              out.event_mshr_full = 1;
            end
          end else if (free < 0) begin
            info.action = A3_WAIT_MSHR;
            out.event_mshr_full = 1;
          end else if (!in.memq_room) begin
            info.action = A3_WAIT_MEMQ;
            out.event_mem_stall = 1;
          end else begin
            info.action = acc.op.bypass ? A3_BYPASS : A3_MISS;
            accepted = 1;
            out.event_miss = 1;
            for (int m = 0; m < NUM_MSHRS; m++) begin
              if (mshr_live[m] && mshr_closed[m] && (mshr_line[m] == acc.line)) begin
                info.closed_line_reread = 1;
              end
            end
            mshr_live[free] = 1;
            mshr_stale[free] = acc.op.bypass;
            mshr_bypass[free] = acc.op.bypass;
            mshr_closed[free] = 0;
            mshr_line[free] = acc.line;
            mshr_count[free] = 1;
            mshr_target[free][0].entry = acc.entry;
            mshr_target[free][0].lanes = acc.lanes;
            out.memq_push = 1;
            out.memq_req = '0;
            out.memq_req.write = 0;
            out.memq_req.id = MEM_ID_W'(free);
            out.memq_req.line = acc.line;
          end
        end
        if (accepted) begin
          out.access_ready = 1;
          out.event_line_access = 1;
          out.pass_valid = 1;
          out.pass.entry = acc.entry;
          out.pass.last = acc.last;
          out.pass.write = acc.op.store;
          out.pass.lanes = acc.lanes;
          out.pass.line = acc.line;
        end
      end

      // A4: the fill's data write or the hit's read, and the pseudo-LRU
      // touch of either, after A3 has chosen its victim
      if (a4.valid && (a4.install || !a4.fill)) plru_touch(a4.set, a4.way);
      if (a4.valid && a4.fill && a4.install) array[a4.set][a4.way] = a4.data;
      if (a4.valid && !a4.fill) a4.data = array[a4.set][a4.way];

      // Invalidate after the install of the same cycle
      if (in.invalidate) begin
        for (int s = 0; s < L1_SETS; s++) begin
          for (int w = 0; w < L1_WAYS; w++) valid[s][w] = 0;
        end
        for (int m = 0; m < NUM_MSHRS; m++) begin
          if (mshr_live[m]) mshr_stale[m] = 1;
        end
      end

      // MSHR free after its last target's A5
      if (free_at_a5 >= 0) begin
        mshr_live[free_at_a5]  = 0;
        mshr_count[free_at_a5] = 0;
      end

      // Fill buffer push
      if (in.fill_valid) begin
        if (!out.fill_room) $error("l1 model: fill offered without room");
        fill_mshr.push_back(in.fill_mshr);
        fill_error.push_back(in.fill_error);
        fill_data.push_back(in.fill_data);
      end

      a5 = a4;
      a4 = a4_next;
    endfunction
  endclass

endpackage
