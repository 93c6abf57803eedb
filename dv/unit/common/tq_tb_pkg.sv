// Seed, random draws, message limits and the end of a run, shared by the unit testbenches.
package tq_tb_pkg;

  localparam int unsigned REPORT_LIMIT = 20;  // messages of one kind printed in a run

  // SEED AND PLUSARGS
  // The seed goes to the generator of the calling process, so the initial block that draws the
  // stimulus must make this call.
  function automatic int unsigned seed_from_args();
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    return seed;
  endfunction

  function automatic int unsigned count_from_args(string name, int unsigned fallback);
    int unsigned count;
    if (!$value$plusargs({name, "=%d"}, count)) count = fallback;
    return count;
  endfunction

  // RANDOM DRAWS
  function automatic int below(int limit);
    return int'($urandom_range(limit - 1));
  endfunction

  function automatic bit chance(int per_mille);
    return int'($urandom_range(999)) < per_mille;
  endfunction

  function automatic int pick(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic int clip(int value, int low, int high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  // XORSHIFT64
  // A generator that no simulator seeds, so a seed gives the same run on every build. The state
  // must never be zero.
  function automatic int unsigned xorshift(ref longint unsigned state);
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state[31:0];
  endfunction

  function automatic int unsigned xorshift_below(ref longint unsigned state,
                                                 input int unsigned limit);
    return xorshift(state) % limit;
  endfunction

  // ERRORS AND THE END OF A RUN
  // Counts one more error and returns whether its message is still to be printed
  function automatic bit report(ref int unsigned errors, input int unsigned limit = REPORT_LIMIT);
    errors++;
    return errors <= limit;
  endfunction

  // A failing run ends in $fatal, so the simulator exits with an error status
  task automatic end_run(bit pass, string bench);
    if (!pass) $fatal(1, "%s failed", bench);
    $finish;
  endtask

endpackage
