// Warp table and front-end event channel
//
// Each warp slot is idle, active, waiting at its CTA barrier or draining. We
// check and accept launches, keep the CTA records and barrier counts, and
// walk warps through the exit and fault drains. Every warp owns one
// pending-event register, and one pending event per cycle is sent
// round-robin, so events raised together in one cycle all go out in turn.

module cws_warp_table
  import cws_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_launch_valid,
    input  launch_t                                 i_launch,
    output logic                                    o_launch_accept,
    output logic                                    o_launch_error,
    output logic       [          2:0]              o_launch_error_cause,
    input  logic                                    i_issue_fault_valid,
    input  logic       [   WARP_W-1:0]              i_issue_fault_warp,
    input  logic       [     PC_W-1:0]              i_issue_fault_pc,
    input  logic       [          3:0]              i_issue_fault_cause,
    input  logic                                    i_div_resp_valid,
    input  ctrl_resp_t                              i_div_resp,
    input  logic       [NUM_WARPS-1:0]              i_warp_quiet,
    output logic                                    o_event_valid,
    output event_t                                  o_event,
    output logic       [NUM_WARPS-1:0][        1:0] o_warp_state,
    output logic       [NUM_WARPS-1:0]              o_can_issue,
    output logic       [NUM_WARPS-1:0]              o_waiting,
    output logic       [NUM_WARPS-1:0]              o_fetch_enable,
    output logic       [NUM_WARPS-1:0]              o_launch_pulse,
    output logic       [NUM_WARPS-1:0]              o_flush,
    output logic       [NUM_WARPS-1:0]              o_event_release,
    output logic       [NUM_WARPS-1:0][ALLOC_W-1:0] o_alloc_base,
    output logic       [NUM_WARPS-1:0][ALLOC_W-1:0] o_alloc_size,
    output logic                                    o_div_launch_valid,
    output logic       [   WARP_W-1:0]              o_div_launch_warp,
    output logic       [NUM_LANES-1:0]              o_div_launch_mask,
    output logic                                    o_fault_valid,
    output logic       [   WARP_W-1:0]              o_fault_warp,
    output logic       [     PC_W-1:0]              o_fault_pc,
    output logic       [          3:0]              o_fault_cause
);

  localparam int ALLOC_SUM_W = ALLOC_W + 1;
  localparam int SIZE_LIMIT_W = $clog2(MAX_SIZE_UNITS + 1);
  localparam int SIZE_CMP_W = (ALLOC_W > SIZE_LIMIT_W) ? ALLOC_W : SIZE_LIMIT_W;
  localparam int CTA_SUM_W = CTA_COUNT_W + 1;

  // Warp records
  warp_state_e                                    state_r           [NUM_WARPS];
  warp_state_e                                    state_nxt         [NUM_WARPS];
  logic        [  NUM_WARPS-1:0]                  faulted_r;
  logic        [  NUM_WARPS-1:0]                  faulted_nxt;
  logic        [  NUM_WARPS-1:0][      CTA_W-1:0] cta_r;
  logic        [  NUM_WARPS-1:0][      CTA_W-1:0] cta_nxt;
  logic        [  NUM_WARPS-1:0][    ALLOC_W-1:0] base_r;
  logic        [  NUM_WARPS-1:0][    ALLOC_W-1:0] base_nxt;
  logic        [  NUM_WARPS-1:0][    ALLOC_W-1:0] size_r;
  logic        [  NUM_WARPS-1:0][    ALLOC_W-1:0] size_nxt;

  // Pending events
  // While a warp waits at the CTA barrier its resume pc is parked in the
  // otherwise empty event register, so the release only sets the valid bit.
  logic        [  NUM_WARPS-1:0]                  pending_valid_r;
  logic        [  NUM_WARPS-1:0]                  pending_valid_nxt;
  event_e                                         pending_kind_r    [NUM_WARPS];
  event_e                                         pending_kind_nxt  [NUM_WARPS];
  logic        [  NUM_WARPS-1:0][       PC_W-1:0] pending_pc_r;
  logic        [  NUM_WARPS-1:0][       PC_W-1:0] pending_pc_nxt;
  logic        [  NUM_WARPS-1:0][            3:0] pending_cause_r;
  logic        [  NUM_WARPS-1:0][            3:0] pending_cause_nxt;
  logic        [  NUM_WARPS-1:0]                  raise;

  // CTA records
  logic        [  NUM_WARPS-1:0]                  cta_active_r;
  logic        [  NUM_WARPS-1:0]                  cta_active_nxt;
  logic        [  NUM_WARPS-1:0][CTA_COUNT_W-1:0] cta_expected_r;
  logic        [  NUM_WARPS-1:0][CTA_COUNT_W-1:0] cta_expected_nxt;
  logic        [  NUM_WARPS-1:0][CTA_COUNT_W-1:0] cta_launched_r;
  logic        [  NUM_WARPS-1:0][CTA_COUNT_W-1:0] cta_launched_nxt;
  logic        [  NUM_WARPS-1:0][CTA_COUNT_W-1:0] cta_exited_r;
  logic        [  NUM_WARPS-1:0][CTA_COUNT_W-1:0] cta_exited_nxt;
  logic        [  NUM_WARPS-1:0][CTA_COUNT_W-1:0] cta_arrived_r;
  logic        [  NUM_WARPS-1:0][CTA_COUNT_W-1:0] cta_arrived_nxt;
  logic        [  NUM_WARPS-1:0]                  cta_release;
  logic        [  NUM_WARPS-1:0][            1:0] cta_exit_count;
  logic        [  NUM_WARPS-1:0]                  cta_arrive;
  logic        [  NUM_WARPS-1:0]                  exit_answer;
  logic        [  NUM_WARPS-1:0]                  exit_fault;

  // Per-warp events of this cycle
  logic        [  NUM_WARPS-1:0]                  launch_hit;
  logic        [  NUM_WARPS-1:0]                  resp_hit;
  logic        [  NUM_WARPS-1:0]                  issue_fault_hit;
  logic        [  NUM_WARPS-1:0]                  release_hit;
  logic        [  NUM_WARPS-1:0]                  drain_ready;
  logic        [  NUM_WARPS-1:0]                  fault_drain_pick;
  logic        [  NUM_WARPS-1:0]                  drain_done;
  logic        [  NUM_WARPS-1:0]                  exit_now;
  logic        [  NUM_WARPS-1:0]                  arrive_now;

  // Launch checks
  warp_state_e                                    launch_state;
  logic                                           launch_busy;
  logic        [ALLOC_SUM_W-1:0]                  alloc_end;
  logic        [ SIZE_CMP_W-1:0]                  alloc_size_wide;
  logic                                           launch_alloc_bad;
  logic                                           launch_count_bad;
  logic                                           launch_cta_full;
  launch_err_e                                    launch_cause;
  logic                                           launch_accept;
  logic                                           launch_fits;

  // Event output
  logic        [  NUM_WARPS-1:0]                  pick_after_last;
  logic        [  NUM_WARPS-1:0]                  pick_mask;
  logic                                           pick_valid;
  logic        [     WARP_W-1:0]                  pick_warp;
  logic        [  NUM_WARPS-1:0]                  picked;
  logic        [     WARP_W-1:0]                  last_sent_r;
  logic                                           event_valid_r;
  event_t                                         event_r;
  event_t                                         event_nxt;
  logic        [  NUM_WARPS-1:0]                  event_release_r;
  logic        [  NUM_WARPS-1:0]                  event_release_nxt;
  logic                                           fault_valid_r;

  // Launch checks
  // Every check reads registered state or the descriptor, which sits in
  // the register block, so only the command strobe arrives late.
  always_comb begin
    launch_state = state_r[i_launch.warp];
    launch_busy = (launch_state != WARP_IDLE) || pending_valid_r[i_launch.warp];

    alloc_end = ALLOC_SUM_W'(i_launch.base) + ALLOC_SUM_W'(i_launch.size);
    alloc_size_wide = SIZE_CMP_W'(i_launch.size);
    launch_alloc_bad = (alloc_end > ALLOC_SUM_W'(ALLOC_UNITS))
        || (alloc_size_wide > SIZE_CMP_W'(MAX_SIZE_UNITS));

    launch_count_bad = (i_launch.cta_warps == '0) || (i_launch.cta_warps > CTA_COUNT_W'(NUM_WARPS));

    launch_cta_full = cta_active_r[i_launch.cta]
        && (cta_launched_r[i_launch.cta] >= cta_expected_r[i_launch.cta]);

    if (launch_busy) begin
      launch_cause = LERR_BUSY;
    end else if (launch_alloc_bad) begin
      launch_cause = LERR_ALLOC;
    end else if (launch_count_bad) begin
      launch_cause = LERR_CTA_COUNT;
    end else if (launch_cta_full) begin
      launch_cause = LERR_CTA_FULL;
    end else begin
      launch_cause = LERR_NONE;
    end

    launch_accept = i_launch_valid && (launch_cause == LERR_NONE);

    // Every check but the busy one, for the per-warp launch decode, which
    // looks at its own warp's state rather than at the selected one
    launch_fits   = !launch_alloc_bad && !launch_count_bad && !launch_cta_full;
  end

  assign o_launch_accept = launch_accept;
  assign o_launch_error = i_launch_valid && (launch_cause != LERR_NONE);
  assign o_launch_error_cause = i_launch_valid ? launch_cause : LERR_NONE;

  assign o_div_launch_valid = launch_accept;
  assign o_div_launch_warp = i_launch.warp;
  assign o_div_launch_mask = i_launch.mask;

  // Barrier release
  // A CTA releases when every warp that has not exited has arrived. Exits
  // counted this cycle are seen by the check in the next one.
  always_comb begin
    for (int c = 0; c < NUM_WARPS; c++) begin
      cta_release[c] = cta_active_r[c] && (cta_arrived_r[c] != '0)
          && ((CTA_SUM_W'(cta_arrived_r[c]) + CTA_SUM_W'(cta_exited_r[c]))
              == CTA_SUM_W'(cta_expected_r[c]));
    end
  end

  // Drain ends
  // Faulted warps leave their CTA one per cycle, lowest number first, so
  // a CTA sees at most two exits in a cycle. Other drains end together.
  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      drain_ready[w] = (state_r[w] == WARP_DRAINING) && i_warp_quiet[w] && !pending_valid_r[w];
    end

    fault_drain_pick = '0;
    for (int w = NUM_WARPS - 1; w >= 0; w--) begin
      if (drain_ready[w] && faulted_r[w]) begin
        fault_drain_pick = '0;
        fault_drain_pick[w] = 1'b1;
      end
    end

    drain_done = drain_ready & (~faulted_r | fault_drain_pick);
  end

  // Warp state and event raising
  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      launch_hit[w] = i_launch_valid && (i_launch.warp == WARP_W'(w)) && launch_fits &&
          (state_r[w] == WARP_IDLE) && !pending_valid_r[w];
      resp_hit[w] = i_div_resp_valid && (i_div_resp.warp == WARP_W'(w))
          && (state_r[w] == WARP_ACTIVE);
      issue_fault_hit[w] = i_issue_fault_valid && (i_issue_fault_warp == WARP_W'(w))
          && (state_r[w] == WARP_ACTIVE) && !resp_hit[w];
      release_hit[w] = (state_r[w] == WARP_WAITING) && cta_release[cta_r[w]];

      state_nxt[w] = state_r[w];
      faulted_nxt[w] = faulted_r[w];
      cta_nxt[w] = cta_r[w];
      base_nxt[w] = base_r[w];
      size_nxt[w] = size_r[w];
      pending_kind_nxt[w] = pending_kind_r[w];
      pending_pc_nxt[w] = pending_pc_r[w];
      pending_cause_nxt[w] = pending_cause_r[w];
      raise[w] = 1'b0;
      exit_now[w] = 1'b0;
      arrive_now[w] = 1'b0;
      o_flush[w] = 1'b0;

      // Launch
      if (launch_hit[w]) begin
        state_nxt[w] = WARP_ACTIVE;
        faulted_nxt[w] = 1'b0;
        cta_nxt[w] = i_launch.cta;
        base_nxt[w] = i_launch.base;
        size_nxt[w] = i_launch.size;
        raise[w] = 1'b1;
        pending_kind_nxt[w] = EVT_LAUNCH;
        pending_pc_nxt[w] = i_launch.pc;
        pending_cause_nxt[w] = FAULT_NONE;
        o_flush[w] = 1'b1;
      end

      // Divergence answers
      if (resp_hit[w]) begin
        unique case (div_answer_e'(i_div_resp.kind))
          DIV_RESUME: begin
            raise[w] = 1'b1;
            pending_kind_nxt[w] = EVT_RESUME;
            pending_pc_nxt[w] = i_div_resp.pc;
            pending_cause_nxt[w] = FAULT_NONE;
          end
          DIV_EXIT: begin
            state_nxt[w] = WARP_DRAINING;
            exit_now[w] = 1'b1;
            raise[w] = 1'b1;
            pending_kind_nxt[w] = EVT_EXIT;
            pending_pc_nxt[w] = '0;
            pending_cause_nxt[w] = FAULT_NONE;
            o_flush[w] = 1'b1;
          end
          DIV_FAULT: begin
            state_nxt[w] = WARP_DRAINING;
            faulted_nxt[w] = 1'b1;
            raise[w] = 1'b1;
            pending_kind_nxt[w] = EVT_FAULT;
            pending_pc_nxt[w] = i_div_resp.pc;
            pending_cause_nxt[w] = i_div_resp.cause;
            o_flush[w] = 1'b1;
          end
          DIV_BAR: begin
            state_nxt[w] = WARP_WAITING;
            arrive_now[w] = 1'b1;
            pending_kind_nxt[w] = EVT_RESUME;
            pending_pc_nxt[w] = i_div_resp.pc;
            pending_cause_nxt[w] = FAULT_NONE;
          end
          default: ;
        endcase
      end

      // Fault at issue
      if (issue_fault_hit[w]) begin
        state_nxt[w] = WARP_DRAINING;
        faulted_nxt[w] = 1'b1;
        raise[w] = 1'b1;
        pending_kind_nxt[w] = EVT_FAULT;
        pending_pc_nxt[w] = i_issue_fault_pc;
        pending_cause_nxt[w] = i_issue_fault_cause;
        o_flush[w] = 1'b1;
      end

      // Barrier release
      if (release_hit[w]) begin
        state_nxt[w] = WARP_ACTIVE;
        raise[w] = 1'b1;
      end

      // End of drain
      // A faulted warp leaves its CTA only now, so the rest of the CTA
      // sees it as exited once nothing of it is left in flight.
      if (drain_done[w]) begin
        state_nxt[w] = WARP_IDLE;
        exit_now[w]  = faulted_r[w];
      end

      pending_valid_nxt[w] = (pending_valid_r[w] && !picked[w]) || raise[w];
    end
  end

  assign o_launch_pulse = launch_hit;

  // CTA counts
  // An exit comes from at most one divergence answer and one faulted
  // drain per cycle, and an arrival only from a divergence answer.
  always_comb begin
    for (int c = 0; c < NUM_WARPS; c++) begin
      exit_answer[c] = 1'b0;
      exit_fault[c]  = 1'b0;
      cta_arrive[c]  = 1'b0;
      for (int w = 0; w < NUM_WARPS; w++) begin
        if (cta_r[w] == CTA_W'(c)) begin
          exit_answer[c] = exit_answer[c] || (exit_now[w] && !faulted_r[w]);
          exit_fault[c]  = exit_fault[c] || (exit_now[w] && faulted_r[w]);
          cta_arrive[c]  = cta_arrive[c] || arrive_now[w];
        end
      end
      cta_exit_count[c] = {exit_answer[c] && exit_fault[c], exit_answer[c] ^ exit_fault[c]};
    end

    for (int c = 0; c < NUM_WARPS; c++) begin
      cta_active_nxt[c]   = cta_active_r[c];
      cta_expected_nxt[c] = cta_expected_r[c];
      cta_launched_nxt[c] = cta_launched_r[c];
      cta_exited_nxt[c]   = cta_exited_r[c] + CTA_COUNT_W'(cta_exit_count[c]);
      cta_arrived_nxt[c]  = (cta_release[c] ? '0 : cta_arrived_r[c]) + CTA_COUNT_W'(cta_arrive[c]);

      if (launch_accept && (i_launch.cta == CTA_W'(c))) begin
        if (cta_active_r[c]) begin
          cta_launched_nxt[c] = cta_launched_r[c] + 1'b1;
        end else begin
          cta_active_nxt[c]   = 1'b1;
          cta_expected_nxt[c] = i_launch.cta_warps;
          cta_launched_nxt[c] = CTA_COUNT_W'(1);
          cta_exited_nxt[c]   = '0;
          cta_arrived_nxt[c]  = '0;
        end
      end else if (cta_active_r[c] && (cta_exited_nxt[c] == cta_expected_r[c])) begin
        cta_active_nxt[c] = 1'b0;
      end
    end
  end

  // Round-robin event pick
  // Warps after the last one sent win over the rest, which gives the
  // wrap-around order with two plain priority encoders.
  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      pick_after_last[w] = pending_valid_r[w] && (WARP_W'(w) > last_sent_r);
    end
    pick_mask  = (pick_after_last != '0) ? pick_after_last : pending_valid_r;

    pick_valid = (pending_valid_r != '0);
    pick_warp  = '0;
    for (int w = NUM_WARPS - 1; w >= 0; w--) begin
      if (pick_mask[w]) begin
        pick_warp = WARP_W'(w);
      end
    end

    for (int w = 0; w < NUM_WARPS; w++) begin
      picked[w] = pick_valid && (pick_warp == WARP_W'(w));
    end

    event_nxt.kind = pending_kind_r[pick_warp];
    event_nxt.warp = pick_warp;
    event_nxt.pc = pending_pc_r[pick_warp];
    event_nxt.cause = pending_cause_r[pick_warp];

    event_release_nxt = '0;
    if (pick_valid && ((pending_kind_r[pick_warp] == EVT_LAUNCH)
        || (pending_kind_r[pick_warp] == EVT_RESUME))) begin
      event_release_nxt = picked;
    end
  end

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int w = 0; w < NUM_WARPS; w++) begin
        state_r[w] <= WARP_IDLE;
        pending_kind_r[w] <= EVT_LAUNCH;
      end
      faulted_r <= '0;
      cta_r <= '0;
      base_r <= '0;
      size_r <= '0;
      pending_valid_r <= '0;
      pending_pc_r <= '0;
      pending_cause_r <= '0;
      cta_active_r <= '0;
      cta_expected_r <= '0;
      cta_launched_r <= '0;
      cta_exited_r <= '0;
      cta_arrived_r <= '0;
      last_sent_r <= '0;
      event_valid_r <= 1'b0;
      event_r <= '0;
      event_release_r <= '0;
      fault_valid_r <= 1'b0;
    end else begin
      for (int w = 0; w < NUM_WARPS; w++) begin
        state_r[w] <= state_nxt[w];
        pending_kind_r[w] <= pending_kind_nxt[w];
      end
      faulted_r <= faulted_nxt;
      cta_r <= cta_nxt;
      base_r <= base_nxt;
      size_r <= size_nxt;
      pending_valid_r <= pending_valid_nxt;
      pending_pc_r <= pending_pc_nxt;
      pending_cause_r <= pending_cause_nxt;
      cta_active_r <= cta_active_nxt;
      cta_expected_r <= cta_expected_nxt;
      cta_launched_r <= cta_launched_nxt;
      cta_exited_r <= cta_exited_nxt;
      cta_arrived_r <= cta_arrived_nxt;
      if (pick_valid) begin
        last_sent_r <= pick_warp;
      end
      event_valid_r <= pick_valid;
      event_r <= event_nxt;
      event_release_r <= event_release_nxt;
      fault_valid_r <= pick_valid && (event_nxt.kind == EVT_FAULT);
    end
  end

  // Outputs
  // Faults are reported to the status registers as their events go out,
  // so two faults raised in one cycle are both recorded.
  assign o_event_valid = event_valid_r;
  assign o_event = event_r;
  assign o_event_release = event_release_r;
  assign o_fault_valid = fault_valid_r;
  assign o_fault_warp = event_r.warp;
  assign o_fault_pc = event_r.pc;
  assign o_fault_cause = event_r.cause;
  assign o_alloc_base = base_r;
  assign o_alloc_size = size_r;

  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      o_warp_state[w] = state_r[w];
      o_can_issue[w] = (state_r[w] == WARP_ACTIVE);
      o_waiting[w] = (state_r[w] == WARP_WAITING);
      o_fetch_enable[w] = (state_r[w] == WARP_ACTIVE);
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic [NUM_WARPS-1:0] pending_state_ok;
  logic [NUM_WARPS-1:0] cta_counts_ok;

  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      pending_state_ok[w] = !pending_valid_r[w]
          || (state_r[w] == WARP_ACTIVE) || (state_r[w] == WARP_DRAINING);
    end
    for (int c = 0; c < NUM_WARPS; c++) begin
      cta_counts_ok[c] = !cta_active_r[c]
          || ((cta_expected_r[c] != '0)
              && (cta_expected_r[c] <= CTA_COUNT_W'(NUM_WARPS))
              && (cta_launched_r[c] <= cta_expected_r[c])
              && (cta_exited_r[c] <= cta_launched_r[c])
              && ((CTA_SUM_W'(cta_arrived_r[c]) + CTA_SUM_W'(cta_exited_r[c]))
                  <= CTA_SUM_W'(cta_launched_r[c])));
    end
  end

  a_one_pending_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (raise & pending_valid_r) == '0)
  else $error("cws_warp_table: second event raised for a warp with one pending");

  a_pending_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &pending_state_ok)
  else $error("cws_warp_table: event pending for an idle or waiting warp");

  a_one_event_per_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(picked))
  else $error("cws_warp_table: more than one event sent in a cycle");

  a_event_release_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      o_event_release
  ) && ((o_event_release == '0) || o_event_valid))
  else $error("cws_warp_table: event release without a single event");

  a_event_was_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid |=> o_event_valid && !pending_valid_r[o_event.warp])
  else $error("cws_warp_table: sent event still pending");

  a_cta_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &cta_counts_ok)
  else $error("cws_warp_table: CTA counts out of range");

  a_one_fault_exit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(drain_done & faulted_r))
  else $error("cws_warp_table: two faulted warps left their CTAs in one cycle");

  a_launch_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_launch_valid == (o_launch_accept ^ o_launch_error))
  else $error("cws_warp_table: launch neither accepted nor refused");

  a_launch_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      launch_hit == (launch_accept ? NUM_WARPS'(1) << i_launch.warp : '0))
  else $error("cws_warp_table: per-warp launch decode disagrees with the accepted launch");

  a_resp_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_div_resp_valid |-> (state_r[i_div_resp.warp] == WARP_ACTIVE))
  else $error("cws_warp_table: divergence answer for a warp that is not active");

  a_issue_fault_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue_fault_valid |-> (state_r[i_issue_fault_warp] == WARP_ACTIVE))
  else $error("cws_warp_table: issue fault for a warp that is not active");

  a_resp_fault_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_div_resp_valid && i_issue_fault_valid) |-> (i_div_resp.warp != i_issue_fault_warp))
  else $error("cws_warp_table: divergence answer and issue fault for one warp");
`endif

endmodule
