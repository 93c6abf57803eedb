// READ AND WRITE CREDITS (tq_cas_limit)
// Kinds are indexed 0 read, 1 write; the second index is 0 normal, 1 emergency.
class tq_cas_model;
  int credit[NUM_SUBCH][2][2];  // 8 fraction bits
  int allow[NUM_SUBCH][2][2];   // registered permits

  function new();
    reset();
  endfunction

  function void reset();
    foreach (credit[s, k, e]) begin
      credit[s][k][e] = 64 * 256;
      allow[s][k][e] = 0;
    end
  endfunction

  static function int permit_of(int c);
    int n = c >= 0 ? c / 256 : -((-c + 255) / 256);
    if (n < 0) n = 0;
    return n > NUM_PASS ? NUM_PASS : n;
  endfunction

  // End of a cycle: passes of each kind on the issue bus, and the rates and depths of the cycle
  function void update(int s, int passes[2], int rate[2], int emer_rate[2], int depth[2]);
    for (int k = 0; k < 2; k++) begin
      for (int e = 0; e < 2; e++) begin
        int d = 256 * depth[k];
        int c = credit[s][k][e] - 256 * passes[k];
        if (c < -d) c = -d;
        c += e == 1 ? emer_rate[k] : rate[k];
        if (c > d) c = d;
        credit[s][k][e] = c;
        allow[s][k][e] = permit_of(c);
      end
    end
  endfunction
endclass
