// READ AND WRITE CREDITS (tq_cas_limit)
// Kinds are indexed 0 read, 1 write; the second index is 0 normal, 1 emergency.
class tq_cas_model;
  int credit[NUM_SUBCH][2][2];  // 8 fraction bits
  int allow[NUM_SUBCH][2][2];   // registered permits
  longint saturated;            // updates that left a credit at its saturation value

  localparam int SATURATION = -(1 << 23);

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

  // End of a cycle: passes of each kind on the issue bus, the rates and depths of the cycle and
  // the qualified emergency level that the gate used in it. A debt is kept in full, except that an
  // emergency credit outside emergency holds at most D commands of it.
  function void update(int s, int passes[2], int rate[2], int emer_rate[2], int depth[2],
                       bit emergency);
    for (int k = 0; k < 2; k++) begin
      for (int e = 0; e < 2; e++) begin
        int r = e == 1 ? emer_rate[k] : rate[k];
        longint d = 256 * depth[k];
        longint c = longint'(credit[s][k][e]) - 256 * passes[k] + r;
        longint lowest = (e == 1 && !emergency) ? r - d : SATURATION;
        if (c < lowest) c = lowest;
        if (c > d) c = d;
        if (c == SATURATION) saturated++;
        credit[s][k][e] = int'(c);
        allow[s][k][e] = permit_of(int'(c));
      end
    end
  endfunction
endclass
