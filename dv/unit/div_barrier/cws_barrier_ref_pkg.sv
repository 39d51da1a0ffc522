// Barrier-build divergence rules of one warp, for the unit testbench

package cws_barrier_ref_pkg;
  import cws_pkg::*;

  localparam int SLOT_LIMIT = 64;

  typedef logic [NUM_LANES-1:0] lanes_t;

  typedef enum int {
    THREAD_EXITED,
    THREAD_ACTIVE,
    THREAD_READY,
    THREAD_PARKED,
    THREAD_CTA
  } thread_state_e;

  // What one resolution did, for the coverage counters
  typedef struct packed {
    logic slots_full;
    logic yield;
    logic yield_elsewhere;
    logic divergent;
    logic regroup;
    logic merge;
    logic wrap;
    logic arrival;
    logic clash;
    logic deadlock;
    logic bsync_invalid;
    logic bssy_reentry;
    int   releases;
    int   barriers_valid;
  } resolve_info_t;

  function automatic bit known_opcode(logic [OPCODE_W-1:0] opcode);
    return opcode inside {CTRL_BRA, CTRL_BSSY, CTRL_BSYNC, CTRL_BAR, CTRL_EXIT};
  endfunction

  class cws_barrier_warp;
    thread_state_e            state        [    NUM_LANES];
    logic          [PC_W-1:0] pc           [    NUM_LANES];
    int                       parked_at    [    NUM_LANES];
    bit                       barrier_valid[NUM_CBARRIERS];
    lanes_t                   barrier_mask [NUM_CBARRIERS];
    int                       elected;
    int                       slots;

    function new();
      launch('0);
    endfunction

    function void copy(cws_barrier_warp from);
      state = from.state;
      pc = from.pc;
      parked_at = from.parked_at;
      barrier_valid = from.barrier_valid;
      barrier_mask = from.barrier_mask;
      elected = from.elected;
      slots = from.slots;
    endfunction

    function lanes_t mask_of(thread_state_e which);
      lanes_t mask = '0;
      for (int t = 0; t < NUM_LANES; t++) mask[t] = (state[t] == which);
      return mask;
    endfunction

    function lanes_t active();
      return mask_of(THREAD_ACTIVE);
    endfunction

    function lanes_t live();
      return ~mask_of(THREAD_EXITED);
    endfunction

    function lanes_t parked_at_barrier(int n);
      lanes_t mask = '0;
      for (int t = 0; t < NUM_LANES; t++) begin
        mask[t] = (state[t] == THREAD_PARKED && parked_at[t] == n);
      end
      return mask;
    endfunction

    function lanes_t ready_at(logic [PC_W-1:0] where);
      lanes_t mask = '0;
      for (int t = 0; t < NUM_LANES; t++) mask[t] = (state[t] == THREAD_READY && pc[t] == where);
      return mask;
    endfunction

    function int valid_barriers();
      int count = 0;
      foreach (barrier_valid[n]) count += int'(barrier_valid[n]);
      return count;
    endfunction

    function void launch(lanes_t mask);
      elected = 0;
      for (int t = NUM_LANES - 1; t >= 0; t--) begin
        state[t] = mask[t] ? THREAD_ACTIVE : THREAD_EXITED;
        pc[t] = '0;
        parked_at[t] = 0;
        if (mask[t]) elected = t;
      end
      foreach (barrier_valid[n]) begin
        barrier_valid[n] = 1'b0;
        barrier_mask[n]  = '0;
      end
      slots = 0;
    endfunction

    function void issue();
      if (slots < SLOT_LIMIT) slots++;
    endfunction

    // Moves the threads of a mask to a state at one pc
    function void set_threads(lanes_t mask, thread_state_e which, logic [PC_W-1:0] where);
      for (int t = 0; t < NUM_LANES; t++) begin
        if (mask[t]) begin
          state[t] = which;
          pc[t] = where;
        end
      end
    endfunction

    // Elects the next group from the ready threads and returns its pc
    function logic [PC_W-1:0] elect(bit after_yield, logic [PC_W-1:0] yield_pc,
                                    inout resolve_info_t info);
      lanes_t candidates = mask_of(THREAD_READY);
      lanes_t elsewhere = candidates & ~ready_at(yield_pc);
      lanes_t group;
      int chosen = elected;

      if (after_yield && elsewhere != '0) begin
        candidates = elsewhere;
        info.yield_elsewhere = 1'b1;
      end
      for (int step = 1; step <= NUM_LANES; step++) begin
        chosen = (elected + step) % NUM_LANES;
        if (candidates[chosen]) break;
      end
      info.wrap = (chosen <= elected);

      group = ready_at(pc[chosen]);
      set_threads(group, THREAD_ACTIVE, pc[chosen]);
      elected = chosen;
      slots   = 0;
      return pc[chosen];
    endfunction

    // Release, CTA arrival and election. Returns 0 on a deadlock.
    function bit regroup(bit after_yield, logic [PC_W-1:0] yield_pc, output ctrl_resp_t resp,
                         inout resolve_info_t info);
      lanes_t live_now = live();
      lanes_t parked;
      lanes_t waiting;
      resp = '0;
      info.regroup = 1'b1;

      // Release
      for (int n = 0; n < NUM_CBARRIERS; n++) begin
        parked = parked_at_barrier(n);
        if (parked == '0) continue;
        if (!barrier_valid[n] || (barrier_mask[n] & live_now & ~parked) == '0) begin
          for (int t = 0; t < NUM_LANES; t++) if (parked[t]) state[t] = THREAD_READY;
          barrier_valid[n] = 1'b0;
          info.releases++;
        end
      end

      // CTA arrival
      resp.kind = DIV_RESUME;
      if (mask_of(THREAD_READY) == '0) begin
        waiting = mask_of(THREAD_CTA);
        if (live_now == '0 || waiting != live_now) return 1'b0;
        for (int t = 0; t < NUM_LANES; t++) if (waiting[t]) state[t] = THREAD_READY;
        resp.kind = DIV_BAR;
        info.arrival = 1'b1;
      end

      resp.pc = elect(after_yield, yield_pc, info);
      return 1'b1;
    endfunction

    // Resolves one control micro-op. A fault leaves the warp as it was.
    function ctrl_resp_t resolve(ctrl_req_t req, output resolve_info_t info);
      cws_barrier_warp trial = new();
      ctrl_resp_t resp;
      lanes_t group = active();
      lanes_t was_ready = mask_of(THREAD_READY);
      lanes_t taken = req.taken & group;
      logic [PC_W-1:0] next_pc = req.pc + 1;
      int n = int'(req.barrier);
      bit continues = 1'b0;
      bit ok = 1'b1;

      info = '0;
      info.slots_full = (slots >= SLOT_LIMIT);
      resp = '{kind: DIV_RESUME, warp: req.warp, pc: next_pc, cause: FAULT_NONE};
      trial.copy(this);

      // A warp with no live thread, from an empty launch, exits at once
      if (live() == '0 && known_opcode(req.opcode)) begin
        return '{kind: DIV_EXIT, warp: req.warp, pc: '0, cause: FAULT_NONE};
      end

      case (req.opcode)
        CTRL_BRA: begin
          if (taken == group) begin
            continues = 1'b1;
            next_pc   = req.target;
          end else if (taken == '0) begin
            continues = 1'b1;
          end else begin
            info.divergent = 1'b1;
            trial.set_threads(taken, THREAD_READY, req.target);
            trial.set_threads(group & ~taken, THREAD_READY, next_pc);
            ok = trial.regroup(1'b0, '0, resp, info);
          end
        end

        CTRL_BSSY: begin
          if (barrier_valid[n] && (barrier_mask[n] & live() & ~group) != '0) begin
            info.clash = 1'b1;
            ok = 1'b0;
          end else begin
            info.bssy_reentry = barrier_valid[n];
            trial.barrier_valid[n] = 1'b1;
            trial.barrier_mask[n] = group;
            continues = 1'b1;
          end
        end

        CTRL_BSYNC: begin
          info.bsync_invalid = !barrier_valid[n];
          trial.set_threads(group, THREAD_PARKED, next_pc);
          for (int t = 0; t < NUM_LANES; t++) if (group[t]) trial.parked_at[t] = n;
          ok = trial.regroup(1'b0, '0, resp, info);
          info.deadlock = !ok;
        end

        CTRL_BAR: begin
          trial.set_threads(group, THREAD_CTA, next_pc);
          ok = trial.regroup(1'b0, '0, resp, info);
          info.deadlock = !ok;
        end

        CTRL_EXIT: begin
          trial.set_threads(group, THREAD_EXITED, '0);
          if (trial.live() == '0) begin
            resp.kind = DIV_EXIT;
            resp.pc   = '0;
          end else begin
            ok = trial.regroup(1'b0, '0, resp, info);
            info.deadlock = !ok;
          end
        end

        default: ok = 1'b0;
      endcase

      // Rotation
      if (continues) begin
        resp.pc = next_pc;
        if (slots >= SLOT_LIMIT) begin
          info.yield = 1'b1;
          trial.set_threads(group, THREAD_READY, next_pc);
          void'(trial.regroup(1'b1, next_pc, resp, info));
        end
      end

      if (!ok) begin
        resp.kind = DIV_FAULT;
        resp.pc   = req.pc;
        if (info.clash) resp.cause = FAULT_BARRIER_CLASH;
        else if (info.deadlock) resp.cause = FAULT_DEADLOCK;
        else resp.cause = FAULT_BAD_CTRL;
        info.releases = 0;
        info.regroup  = 1'b0;
        info.arrival  = 1'b0;
      end else begin
        info.merge = (resp.kind != DIV_EXIT) && ((trial.active() & was_ready) != '0) &&
            ((trial.active() & group) != '0);
        copy(trial);
      end
      info.barriers_valid = valid_barriers();
      resp.warp = req.warp;
      return resp;
    endfunction
  endclass

endpackage
