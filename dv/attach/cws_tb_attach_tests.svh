// Rate tests of the attached build

// Independent MMA pairs, measured through the real unit
// The first micro-op of a pair keeps A and B in its collector with its reuse
// bits, so a pair reads A, B and its two C slices and writes two D slices.
// Register r of warp w sits in bank (r + w) mod 4, so the four rows read by a
// pair and the destinations written next to each other fall in four
// different banks in every warp.
localparam int MMA_RATE_WINDOW = 20000;
localparam int MMA_RATE_WARMUP = 200;
localparam int MMA_PAIRS = 360;
localparam int MMA_MIX_GROUPS = 330;

function automatic cws_program mma_pair_kernel(int w);
  cws_builder b = new();
  prologue(b, w, 8);
  for (int k = 0; k < MMA_PAIRS; k++) begin
    int d = 8 + (2 * k) % 24;
    void'(b.mma(mma_op(0), d, 4, 5, 6, 3'b011));
    void'(b.mma(mma_op(MMA_SLICE_COUNT - 1), d + 1, 4, 5, 7));
  end
  b.dump_and_exit(1, 8, 32);
  return b.prog;
endfunction

// One MMA pair and two independent ALU micro-ops a group
// Each group reads two rows from every bank (A, B, C0 and C1 of the pair in
// banks 0 to 3, then R10 and R11, R8 and R9 for the ALU) and writes one row
// into every bank.
function automatic cws_program mma_mix_kernel(int w);
  cws_builder b = new();
  int ops[5] = '{ALU_ADD, ALU_SUB, ALU_XOR, ALU_AND, ALU_OR};
  prologue(b, w, 12);
  for (int k = 0; k < MMA_MIX_GROUPS; k++) begin
    int d = 12 + 4 * (k % 5);
    void'(b.mma(mma_op(0), d, 4, 5, 6, 3'b011));
    void'(b.mma(mma_op(MMA_SLICE_COUNT - 1), d + 1, 4, 5, 7));
    void'(b.alu(ops[k % 5], d + 2, 10, 11));
    void'(b.alu(ops[(k + 2) % 5], d + 3, 8, 9));
  end
  b.dump_and_exit(1, 8, 32);
  return b.prog;
endfunction

task automatic test_perf_mma(bit mix);
  longint issued, accepted;
  logic [31:0] reads_before, reads_after;
  real mma_rate, total_rate;
  start_clean();
  for (int w = 0; w < NUM_WARPS; w++) launch(w, mix ? mma_mix_kernel(w) : mma_pair_kernel(w));
  wait_cycles(MMA_RATE_WARMUP);
  apb_read(ADDR_READ_COUNT, reads_before);
  issued = trace_count;
  accepted = mma_port.accepted;
  wait_cycles(MMA_RATE_WINDOW);
  mma_rate = real'(mma_port.accepted - accepted) / real'(MMA_RATE_WINDOW);
  total_rate = real'(trace_count - issued) / real'(MMA_RATE_WINDOW);
  apb_read(ADDR_READ_COUNT, reads_after);
  $display("INFO %0d register reads for %0d MMA micro-ops and %0d others", reads_after - reads_before,
           mma_port.accepted - accepted, trace_count - issued - (mma_port.accepted - accepted));
  if (mix) begin
    $display("INFO MMA micro-ops %0.3f a cycle, others %0.3f", mma_rate, total_rate - mma_rate);
    perf_report("mma_alu_mix_issue_rate", total_rate, ">=", 0.85);
  end else begin
    perf_report("mma_pair_rate", mma_rate, ">=", 0.45);
  end
  final_checks();
endtask

string attach_test_names[] = '{"perf_mma_pairs", "perf_mma_alu_mix"};

// Our names join the list that the test selection checks
initial begin
  automatic int first = test_names.size();
  test_names = new[first + attach_test_names.size()] (test_names);
  foreach (attach_test_names[i]) test_names[first+i] = attach_test_names[i];
end

initial begin
  wait (tests_started);
  if (test_name == "perf_mma_pairs") begin
    test_perf_mma(0);
    end_test();
  end
end

initial begin
  wait (tests_started);
  if (test_name == "perf_mma_alu_mix") begin
    test_perf_mma(1);
    end_test();
  end
end
