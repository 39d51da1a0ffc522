// Per-warp scoreboards
//
// Each warp has SB_ENTRIES entries, each naming one register with a
// pending-write flag and a count of reads still waiting in collectors. We
// compare both buffer entries of every warp against its entries each cycle
// and report RAW, WAW, WAR and entry-count blocks for the scheduler's
// eligibility register. The allocation plan for every warp's head is built
// from the same compares, so an issue only selects which warp's plan is
// written and the compares stay off the issue pick path. Read releases are
// counted per entry into a register and subtracted one cycle later, and the
// pending-read view compares the count with that register, so a release
// still clears its read for the next cycle's checks.

module cws_scoreboard
  import cws_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic         [              NUM_WARPS-1:0] i_clear,
    input  ibuf_entry_t  [              NUM_WARPS-1:0] i_head,
    input  ibuf_entry_t  [              NUM_WARPS-1:0] i_second,
    output logic         [              NUM_WARPS-1:0] o_head_blocked,
    output logic         [              NUM_WARPS-1:0] o_second_blocked,
    input  logic                                       i_issue_valid,
    input  issue_t                                     i_issue,
    input  reg_release_t [NUM_COLLECTORS*NUM_SRCS-1:0] i_read_release,
    input  reg_release_t                               i_write_release
);

  localparam int NUM_OPS = NUM_SRCS + 1;
  localparam int NUM_READ_RELEASES = NUM_COLLECTORS * NUM_SRCS;
  localparam int READS_W = $clog2(NUM_READ_RELEASES + 1);
  localparam int COUNT_W = $clog2(SB_ENTRIES + 1);
  localparam int NEED_W = $clog2(2 * NUM_OPS + 1);
  localparam int INC_W = $clog2(NUM_SRCS + 1);
  localparam int RANK_W = $clog2(SB_ENTRIES + 1);
  localparam int NEED_MAX = 2 * NUM_OPS;

  // The free-entry count is sorted rather than added
  if ((SB_ENTRIES & (SB_ENTRIES - 1)) != 0 || SB_ENTRIES > NEED_MAX) begin : g_entries_check
    $error(
        "cws_scoreboard: built for a power of two up to %0d entries, SB_ENTRIES is %0d",
        NEED_MAX,
        SB_ENTRIES
    );
  end

  // Entry state
  logic [        NUM_WARPS-1:0][SB_ENTRIES-1:0][            REG_W-1:0] reg_r;
  logic [        NUM_WARPS-1:0][SB_ENTRIES-1:0][            REG_W-1:0] reg_nxt;
  logic [        NUM_WARPS-1:0][SB_ENTRIES-1:0]                        write_r;
  logic [        NUM_WARPS-1:0][SB_ENTRIES-1:0]                        write_nxt;
  logic [        NUM_WARPS-1:0][SB_ENTRIES-1:0][          READS_W-1:0] reads_r;
  logic [        NUM_WARPS-1:0][SB_ENTRIES-1:0][          READS_W-1:0] reads_nxt;
  logic [        NUM_WARPS-1:0][SB_ENTRIES-1:0][          READS_W-1:0] release_r;
  logic [        NUM_WARPS-1:0][SB_ENTRIES-1:0][          READS_W-1:0] release_nxt;

  // Release decode
  logic [NUM_READ_RELEASES-1:0][ NUM_WARPS-1:0]                        read_release_warp;
  logic [        NUM_WARPS-1:0]                                        write_release_warp;

  // Entry view and release matches per warp
  logic [        NUM_WARPS-1:0][SB_ENTRIES-1:0]                        entry_valid;
  logic [        NUM_WARPS-1:0][SB_ENTRIES-1:0]                        write_release_hit;
  logic [        NUM_WARPS-1:0][SB_ENTRIES-1:0][NUM_READ_RELEASES-1:0] read_release_hit;

  // Ones first by a bitonic network, so bit k-1 is set when at least k
  // inputs are set
  function automatic logic [SB_ENTRIES-1:0] sort_ones(input logic [SB_ENTRIES-1:0] bits);
    logic [SB_ENTRIES-1:0] sorted;
    logic                  high;
    logic                  low;
    sorted = bits;
    for (int k = 2; k <= SB_ENTRIES; k = k * 2) begin
      for (int j = k / 2; j > 0; j = j / 2) begin
        for (int i = 0; i < SB_ENTRIES; i++) begin
          if ((i ^ j) > i) begin
            high = sorted[i] || sorted[i^j];
            low  = sorted[i] && sorted[i^j];
            if ((i & k) == 0) begin
              sorted[i]   = high;
              sorted[i^j] = low;
            end else begin
              sorted[i]   = low;
              sorted[i^j] = high;
            end
          end
        end
      end
    end
    return sorted;
  endfunction

  // Release warp decode
  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      for (int r = 0; r < NUM_READ_RELEASES; r++) begin
        read_release_warp[r][w] = i_read_release[r].valid && (i_read_release[r].warp == WARP_W'(w));
      end
      write_release_warp[w] = i_write_release.valid && (i_write_release.warp == WARP_W'(w));
    end
  end

  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_warp
    logic [   NUM_OPS-1:0]                 head_present;
    logic [   NUM_OPS-1:0][     REG_W-1:0] head_reg;
    logic [   NUM_OPS-1:0]                 second_present;
    logic [   NUM_OPS-1:0][     REG_W-1:0] second_reg;
    logic [SB_ENTRIES-1:0]                 reads_pending;
    logic [SB_ENTRIES-1:0]                 write_pending;
    logic [SB_ENTRIES-1:0]                 entry_free;
    logic [    NEED_MAX:0]                 open_at_least;
    logic                                  release_frees;
    logic [           1:0]                 head_short;
    logic [           1:0]                 second_short;
    logic [   NUM_OPS-1:0][SB_ENTRIES-1:0] head_hit;
    logic [   NUM_OPS-1:0][SB_ENTRIES-1:0] second_hit;
    logic [    NEED_W-1:0]                 head_need;
    logic [    NEED_W-1:0]                 second_need;
    logic                                  head_hazard;
    logic                                  second_hazard;
    logic [   NUM_OPS-1:0]                 op_hit;
    logic [   NUM_OPS-1:0]                 op_new;
    logic [   NUM_OPS-1:0][   NUM_OPS-1:0] op_same;
    logic [   NUM_OPS-1:0][    RANK_W-1:0] op_rank;
    logic [   NUM_OPS-1:0][     INC_W-1:0] op_share;
    logic [SB_ENTRIES-1:0]                 entry_joined;
    logic [SB_ENTRIES-1:0]                 entry_open;
    logic [SB_ENTRIES-1:0]                 release_open;
    logic [SB_ENTRIES-1:0][    RANK_W-1:0] entry_rank;
    logic [   NUM_OPS-1:0][SB_ENTRIES-1:0] take_slot;
    logic [   NUM_OPS-1:0][   NUM_OPS-1:0] op_rank_is;
    logic [   NUM_OPS-1:0][SB_ENTRIES-1:0] op_take;
    logic [    RANK_W-1:0]                 new_count;
    logic                                  alloc_en;
    logic [SB_ENTRIES-1:0]                 alloc_taken;
    logic [SB_ENTRIES-1:0][     REG_W-1:0] alloc_reg;
    logic [SB_ENTRIES-1:0]                 alloc_write;
    logic [SB_ENTRIES-1:0][     INC_W-1:0] hit_reads;
    logic [SB_ENTRIES-1:0][     INC_W-1:0] taken_reads;
    logic [SB_ENTRIES-1:0][   READS_W-1:0] release_reads;
    logic [SB_ENTRIES-1:0][   READS_W-1:0] outstanding;

    // Operand 0 is the destination
    always_comb begin
      head_present[0]   = i_head[w].dst.read;
      head_reg[0]       = i_head[w].dst.reg_num;
      second_present[0] = i_second[w].dst.read;
      second_reg[0]     = i_second[w].dst.reg_num;
      for (int k = 0; k < NUM_SRCS; k++) begin
        head_present[k+1]   = i_head[w].src[k].read;
        head_reg[k+1]       = i_head[w].src[k].reg_num;
        second_present[k+1] = i_second[w].src[k].read;
        second_reg[k+1]     = i_second[w].src[k].reg_num;
      end
    end

    // Entry view with this cycle's write release applied
    // A write released now counts as already clear, so a dependent head
    // becomes eligible in the cycle after writeback. The reads released in
    // the last cycle are still in reads_r and are taken out by release_r.
    // The release arrives late and frees at most one entry, so the free
    // count is the registered count of open entries plus that one.
    always_comb begin
      for (int e = 0; e < SB_ENTRIES; e++) begin
        outstanding[e] = reads_r[w][e] - release_r[w][e];
        reads_pending[e] = reads_r[w][e] != release_r[w][e];
        entry_valid[w][e] = write_r[w][e] || reads_pending[e];
        entry_open[e] = !write_r[w][e] && !reads_pending[e];
        write_release_hit[w][e] = write_release_warp[w] && write_r[w][e] &&
            (reg_r[w][e] == i_write_release.reg_num);
        write_pending[e] = write_r[w][e] && !write_release_hit[w][e];
        entry_free[e] = !write_pending[e] && !reads_pending[e];
      end
      open_at_least = (NEED_MAX + 1)'({sort_ones(entry_open), 1'b1});
      release_frees = (write_release_hit[w] & ~reads_pending) != '0;
    end

    // Register compares against every entry
    always_comb begin
      for (int j = 0; j < NUM_OPS; j++) begin
        for (int e = 0; e < SB_ENTRIES; e++) begin
          head_hit[j][e] = head_present[j] && entry_valid[w][e] && (reg_r[w][e] == head_reg[j]);
          second_hit[j][e] = second_present[j] && entry_valid[w][e] &&
              (reg_r[w][e] == second_reg[j]);
        end
      end
    end

    // Hazards and entry count
    always_comb begin
      head_hazard   = 1'b0;
      second_hazard = 1'b0;
      head_need     = '0;
      second_need   = '0;
      for (int e = 0; e < SB_ENTRIES; e++) begin
        if (write_pending[e] || reads_pending[e]) begin
          head_hazard   = head_hazard || head_hit[0][e];
          second_hazard = second_hazard || second_hit[0][e];
        end
        for (int j = 1; j < NUM_OPS; j++) begin
          if (write_pending[e]) begin
            head_hazard   = head_hazard || head_hit[j][e];
            second_hazard = second_hazard || second_hit[j][e];
          end
        end
      end
      for (int j = 0; j < NUM_OPS; j++) begin
        head_need   = head_need + NEED_W'(head_present[j]);
        second_need = second_need + NEED_W'(second_present[j]);
      end

      // Entry count, both cases ready before the release selects one
      head_short   = '0;
      second_short = '0;
      for (int n = 1; n <= NEED_MAX; n++) begin
        if (head_need == NEED_W'(n)) begin
          head_short = {!open_at_least[n-1], !open_at_least[n]};
        end
        if (head_need + second_need == NEED_W'(n)) begin
          second_short = {!open_at_least[n-1], !open_at_least[n]};
        end
      end
      o_head_blocked[w]   = head_hazard || head_short[release_frees];
      o_second_blocked[w] = second_hazard || second_short[release_frees];
    end

    // Allocation plan for the head
    // An operand that matches a valid entry joins it. The first operand of a
    // new register takes a free entry and later operands with that register
    // share it. New registers take the free entries in ascending order, the
    // n-th new register the n-th free entry.
    always_comb begin
      for (int j = 0; j < NUM_OPS; j++) begin
        op_hit[j] = |head_hit[j];
        for (int i = 0; i < NUM_OPS; i++) begin
          op_same[j][i] = head_present[j] && head_present[i] && (head_reg[j] == head_reg[i]);
        end
      end

      new_count = '0;
      for (int j = 0; j < NUM_OPS; j++) begin
        op_new[j] = head_present[j] && !op_hit[j];
        for (int i = 0; i < j; i++) begin
          if (op_same[j][i]) begin
            op_new[j] = 1'b0;
          end
        end
        op_rank[j] = new_count;
        new_count  = new_count + RANK_W'(op_new[j]);
      end

      // Reads brought by each new register
      for (int i = 0; i < NUM_OPS; i++) begin
        op_share[i] = '0;
        for (int j = 1; j < NUM_OPS; j++) begin
          op_share[i] = op_share[i] + INC_W'(op_same[j][i]);
        end
      end

      // Open entries and their rank
      // An entry open in registered state is not valid, so no operand can
      // join it, and its rank comes from registered state alone. The entry
      // that a write release opens now ranks after all of them, so the late
      // release only adds one entry at the end and moves no other one.
      for (int e = 0; e < SB_ENTRIES; e++) begin
        entry_joined[e] = 1'b0;
        for (int j = 0; j < NUM_OPS; j++) begin
          entry_joined[e] = entry_joined[e] || head_hit[j][e];
        end
        release_open[e] = write_release_hit[w][e] && !reads_pending[e] && !entry_joined[e];
      end
      for (int e = 0; e < SB_ENTRIES; e++) begin
        entry_rank[e] = '0;
        for (int f = 0; f < e; f++) begin
          entry_rank[e] = entry_rank[e] + RANK_W'(entry_open[f]);
        end
      end
      // The n-th open entry, one-hot over the entries
      for (int n = 0; n < NUM_OPS; n++) begin
        for (int e = 0; e < SB_ENTRIES; e++) begin
          take_slot[n][e] = (entry_open[e] && (entry_rank[e] == RANK_W'(n))) ||
              (release_open[e] && open_at_least[n] && !open_at_least[n+1]);
        end
      end

      for (int j = 0; j < NUM_OPS; j++) begin
        for (int n = 0; n < NUM_OPS; n++) begin
          op_rank_is[j][n] = op_rank[j] == RANK_W'(n);
        end
        for (int e = 0; e < SB_ENTRIES; e++) begin
          op_take[j][e] = 1'b0;
          for (int n = 0; n < NUM_OPS; n++) begin
            op_take[j][e] = op_take[j][e] || (op_new[j] && op_rank_is[j][n] && take_slot[n][e]);
          end
        end
      end

      // Entry updates
      // A taken entry was free, so its reads are only those of the new
      // register. A joined entry adds the matching sources to its count.
      for (int e = 0; e < SB_ENTRIES; e++) begin
        alloc_taken[e] = 1'b0;
        alloc_reg[e]   = '0;
        taken_reads[e] = '0;
        hit_reads[e]   = '0;
        for (int j = 0; j < NUM_OPS; j++) begin
          alloc_taken[e] = alloc_taken[e] || op_take[j][e];
          alloc_reg[e]   = alloc_reg[e] | (op_take[j][e] ? head_reg[j] : '0);
          taken_reads[e] = taken_reads[e] | (op_take[j][e] ? op_share[j] : '0);
        end
        for (int j = 1; j < NUM_OPS; j++) begin
          hit_reads[e] = hit_reads[e] + INC_W'(head_hit[j][e]);
        end
        alloc_write[e] = head_hit[0][e] || op_take[0][e];
      end
    end

    // Read releases
    // The count goes into release_r, off the allocation path. The entry
    // keeps its register meanwhile because its reads are still pending.
    always_comb begin
      for (int e = 0; e < SB_ENTRIES; e++) begin
        release_reads[e] = '0;
        for (int r = 0; r < NUM_READ_RELEASES; r++) begin
          read_release_hit[w][e][r] = read_release_warp[r][w] && reads_pending[e] &&
              (reg_r[w][e] == i_read_release[r].reg_num);
          release_reads[e] = release_reads[e] + READS_W'(read_release_hit[w][e][r]);
        end
      end
    end

    // Next state
    // The issue only selects this warp's plan, which was built from
    // registered state in parallel with the pick.
    assign alloc_en = i_issue_valid && (i_issue.warp == WARP_W'(w));

    always_comb begin
      for (int e = 0; e < SB_ENTRIES; e++) begin
        if (i_clear[w]) begin
          reg_nxt[w][e]     = reg_r[w][e];
          write_nxt[w][e]   = 1'b0;
          reads_nxt[w][e]   = '0;
          release_nxt[w][e] = '0;
        end else if (alloc_en) begin
          reg_nxt[w][e]     = alloc_taken[e] ? alloc_reg[e] : reg_r[w][e];
          write_nxt[w][e]   = write_pending[e] || alloc_write[e];
          reads_nxt[w][e]   = (outstanding[e] + READS_W'(hit_reads[e])) | READS_W'(taken_reads[e]);
          release_nxt[w][e] = release_reads[e];
        end else begin
          reg_nxt[w][e]     = reg_r[w][e];
          write_nxt[w][e]   = write_pending[e];
          reads_nxt[w][e]   = outstanding[e];
          release_nxt[w][e] = release_reads[e];
        end
      end
    end
  end

  // Only the register fields of the micro-ops matter here. The issued
  // micro-op itself is read by the assertions alone.
  logic unused_fields;
  assign unused_fields = ^{i_head, i_second, i_issue};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reg_r     <= '0;
      write_r   <= '0;
      reads_r   <= '0;
      release_r <= '0;
    end else begin
      reg_r     <= reg_nxt;
      write_r   <= write_nxt;
      reads_r   <= reads_nxt;
      release_r <= release_nxt;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // Checker values from each warp's plan
  // The free entries with the one a write release opens must cover the new
  // registers, a taken entry must hold no reads, and the read counts must
  // neither wrap below zero nor pass the number of read slots. The free
  // count is also summed entry by entry to check the split count.
  logic [NUM_WARPS-1:0]                 alloc_room;
  logic [NUM_WARPS-1:0]                 free_count_split;
  logic [NUM_WARPS-1:0][SB_ENTRIES-1:0] reads_underflow;
  logic [NUM_WARPS-1:0][SB_ENTRIES-1:0] reads_overflow;
  logic [NUM_WARPS-1:0][SB_ENTRIES-1:0] take_busy;
  logic [NUM_WARPS-1:0][SB_ENTRIES-1:0] release_opens;

  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_warp_check
    logic [SB_ENTRIES-1:0][INC_W-1:0] alloc_reads;
    logic [    RANK_W-1:0]            open_count;
    logic [    RANK_W-1:0]            new_regs;
    logic [   COUNT_W-1:0]            free_count;

    always_comb begin
      open_count = RANK_W'(g_warp[w].release_open != '0);
      new_regs   = '0;
      free_count = '0;
      for (int e = 0; e < SB_ENTRIES; e++) begin
        open_count = open_count + RANK_W'(g_warp[w].entry_open[e]);
        free_count = free_count + COUNT_W'(g_warp[w].entry_free[e]);
      end
      for (int j = 0; j < NUM_OPS; j++) begin
        new_regs = new_regs + RANK_W'(g_warp[w].op_new[j]);
      end
      alloc_room[w] = open_count >= new_regs;
      free_count_split[w] = free_count ==
          COUNT_W'($countones(g_warp[w].entry_open)) + COUNT_W'(g_warp[w].release_frees);
      for (int n = 0; n <= NEED_MAX; n++) begin
        if (g_warp[w].open_at_least[n] != ($countones(g_warp[w].entry_open) >= n)) begin
          free_count_split[w] = 1'b0;
        end
      end

      for (int e = 0; e < SB_ENTRIES; e++) begin
        alloc_reads[e] = g_warp[w].hit_reads[e] | g_warp[w].taken_reads[e];
        release_opens[w][e] = g_warp[w].release_open[e];
        take_busy[w][e] = g_warp[w].alloc_taken[e] &&
            ((g_warp[w].outstanding[e] != '0) || (g_warp[w].hit_reads[e] != '0));
        reads_underflow[w][e] = (release_r[w][e] > reads_r[w][e]) ||
            (g_warp[w].release_reads[e] > g_warp[w].outstanding[e]);
        reads_overflow[w][e] = g_warp[w].alloc_en &&
            ({1'b0, g_warp[w].outstanding[e]} + (READS_W + 1)'(alloc_reads[e]) >
             (READS_W + 1)'(NUM_READ_RELEASES));
      end
    end
  end

  // The plan is built from the head, which the scheduler issues
  a_issue_is_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue_valid |-> (i_issue.entry == i_head[i_issue.warp]))
  else $error("cws_scoreboard: issued micro-op is not the head of warp %0d", i_issue.warp);

  a_issue_not_blocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue_valid |-> !o_head_blocked[i_issue.warp])
  else $error("cws_scoreboard: warp %0d issued with a blocked head", i_issue.warp);

  a_alloc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue_valid |-> alloc_room[i_issue.warp])
  else $error("cws_scoreboard: no free entry for warp %0d", i_issue.warp);

  a_free_count_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_count_split == '1)
  else $error("cws_scoreboard: open entries and release disagree with the free count");

  a_no_issue_on_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_valid |-> !i_clear[i_issue.warp])
  else $error("cws_scoreboard: issue into a warp being cleared");

  a_write_release_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_write_release.valid |-> (write_release_hit[i_write_release.warp] != '0))
  else
    $error(
        "cws_scoreboard: write release of warp %0d R%0d has no entry",
        i_write_release.warp,
        i_write_release.reg_num
    );

  for (genvar r = 0; r < NUM_READ_RELEASES; r++) begin : g_read_release_assert
    logic matched;
    always_comb begin
      matched = 1'b0;
      for (int w = 0; w < NUM_WARPS; w++) begin
        for (int e = 0; e < SB_ENTRIES; e++) begin
          matched = matched || read_release_hit[w][e][r];
        end
      end
    end

    a_read_release_hits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_release[r].valid |-> matched)
    else
      $error(
          "cws_scoreboard: read release %0d of warp %0d R%0d has no entry",
          r,
          i_read_release[r].warp,
          i_read_release[r].reg_num
      );
  end

  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_warp_assert
    a_reads_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) reads_underflow[w] == '0)
    else $error("cws_scoreboard: pending-read count underflow in warp %0d", w);

    a_take_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) take_busy[w] == '0)
    else $error("cws_scoreboard: warp %0d took an entry that is still in use", w);

    a_release_opens_one :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(release_opens[w]))
    else $error("cws_scoreboard: write release opens two entries in warp %0d", w);

    a_reads_no_overflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) reads_overflow[w] == '0)
    else $error("cws_scoreboard: pending-read count overflow in warp %0d", w);

    for (genvar e = 0; e < SB_ENTRIES; e++) begin : g_entry_assert
      for (genvar f = e + 1; f < SB_ENTRIES; f++) begin : g_pair_assert
        a_register_once :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(entry_valid[w][e] && entry_valid[w][f] && (reg_r[w][e] == reg_r[w][f])))
        else $error("cws_scoreboard: warp %0d holds R%0d in two entries", w, reg_r[w][e]);
      end
    end
  end
`endif

endmodule
