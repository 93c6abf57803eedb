// Reference model of row-hammer steering, written from its specification.
package rh_ref_pkg;
  import tq_pkg::*;

  localparam int RESET_HOT = 64;  // RH_HOT reset value
  localparam int RESET_GAP = 64;  // RH_GAP reset value

  // Inputs of one cycle
  typedef struct {
    bit rst_n;
    bit mode;        // MODE bit 5
    int hot;         // RH_HOT
    int gap;         // RH_GAP
    int burst;       // RH_BURST
    bit bucket_end;
    bit hot_pass[NUM_SUBCH][NUM_RANKS];
  } stim_t;

  class rh_ref;
    // Settings in force, timer and buckets in the current cycle
    bit m;
    int h;
    int g;
    int q;
    int tokens [NUM_SUBCH][NUM_RANKS];
    bit permit [NUM_SUBCH][NUM_RANKS];
    bit dropped[NUM_SUBCH][NUM_RANKS];

    // Events of the last step, for the coverage of the testbench
    bit refilled;
    bit released;  // steering left force
    bit halved;
    bit clamped;   // a smaller RH_BURST cut a bucket
    int drops;

    function new();
      clear();
    endfunction

    function void clear();
      m = 0;
      h = RESET_HOT;
      g = RESET_GAP;
      q = 0;
      foreach (tokens[s, r]) begin
        tokens[s][r]  = 0;
        permit[s][r]  = 1;
        dropped[s][r] = 0;
      end
      refilled = 0;
      released = 0;
      halved   = 0;
      clamped  = 0;
      drops    = 0;
    endfunction

    static function int min_of(int a, int b);
      return (a < b) ? a : b;
    endfunction

    static function int max_of(int a, int b);
      return (a > b) ? a : b;
    endfunction

    // Clock edge at the end of the cycle
    function void advance(const ref stim_t in);
      bit pending;
      bit next_m;
      int next_h;
      int next_g;
      bit refill;
      int floor_value;

      if (!in.rst_n) begin
        clear();
        return;
      end

      // Settings in force: the first row that applies
      pending = m && (!in.mode || in.hot > h);
      if (!m) begin
        next_m = in.mode;
        next_h = in.hot;
        next_g = in.gap;
      end else if (pending && g == 1) begin
        next_m = in.mode;
        next_h = in.hot;
        next_g = g;
      end else if (pending) begin
        next_m = 1;
        next_h = min_of(h, in.hot);
        next_g = in.bucket_end ? max_of(1, g / 2) : g;
      end else begin
        next_m = 1;
        next_h = min_of(h, in.hot);
        if (in.gap >= g) next_g = in.gap;
        else if (in.bucket_end) next_g = max_of(in.gap, g / 2);
        else next_g = g;
      end

      // Refill timer
      refill = q + 1 >= g;
      q = refill ? 0 : q + 1;

      // Buckets
      floor_value = m ? -in.burst : 0;
      drops = 0;
      clamped = 0;
      foreach (tokens[s, r]) begin
        int a;
        int value;
        a = tokens[s][r] + (refill ? 1 : 0);
        dropped[s][r] = 0;
        if (in.hot_pass[s][r] && a - 1 >= floor_value) begin
          value = a - 1;
        end else begin
          value = a;
          if (in.hot_pass[s][r] && m) begin
            dropped[s][r] = 1;
            drops++;
          end
        end
        if (tokens[s][r] > in.burst) clamped = 1;
        tokens[s][r] = min_of(value, in.burst);
      end

      refilled = refill;
      released = m && !next_m;
      halved   = m && next_m && next_g < g;
      m = next_m;
      h = next_h;
      g = next_g;
      foreach (permit[s, r]) permit[s][r] = !m || tokens[s][r] > 0;
    endfunction
  endclass

endpackage
