// Error reporting, verdict and random helpers shared by the unit testbenches

package cws_unit_tb_pkg;

  // Error count and verdict of one testbench
  // The first max_reports errors are printed. A testbench that cannot go on
  // sensibly after many errors sets max_errors, and the run ends there.
  class unit_check;
    string name;
    int    errors;
    int    max_reports;
    int    max_errors;

    function new(string name, int max_reports = 20, int max_errors = 0);
      this.name = name;
      this.max_reports = max_reports;
      this.max_errors = max_errors;
      errors = 0;
    endfunction

    function void error(int cycle, string text);
      errors++;
      if (errors <= max_reports) begin
        $display("ERROR: cycle %0d: %s", cycle, text);
      end
      if ((max_errors != 0) && (errors >= max_errors)) begin
        $display("%s: stopped after %0d errors", name, errors);
        finish();
      end
    endfunction

    // A scenario the test must have reached, checked at its end
    function void require(string scenario, int count);
      if (count == 0) begin
        errors++;
        $display("ERROR: scenario not reached: %s", scenario);
      end
    endfunction

    function void watchdog(int cycle, int limit);
      if (cycle > limit) begin
        errors++;
        $display("ERROR: watchdog expired after %0d cycles", cycle);
        finish();
      end
    endfunction

    // The runners read this line and the exit status
    function void finish();
      if (errors == 0) begin
        $display("PASS: %s", name);
        $finish;
      end else begin
        $display("FAIL: %s (%0d errors)", name, errors);
        $fatal(1);
      end
    endfunction
  endclass

  // Seed from +seed=, 1 without it
  // The generator seeded is the calling thread's, as if the caller had
  // called $urandom(seed) itself.
  function automatic int seed_random();
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    return seed;
  endfunction

  function automatic int random_range(int low, int high);
    return low + int'($urandom % unsigned'(high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  // Random vector of any width, one $urandom per 32 bits
  class random_bits #(
      int WIDTH = 32
  );
    static function logic [WIDTH-1:0] draw();
      logic [((WIDTH+31)/32)*32-1:0] bits;
      for (int i = 0; i < WIDTH; i += 32) begin
        bits[i+:32] = $urandom;
      end
      return bits[WIDTH-1:0];
    endfunction
  endclass

endpackage
