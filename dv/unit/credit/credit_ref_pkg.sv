package credit_ref_pkg;
  import tq_pkg::*;

  localparam longint SATURATED = -(longint'(1) << 27);  // 1/16 pJ

  // INPUTS OF ONE CYCLE
  typedef struct {
    bit                               rst_n;
    bit [NUM_SUBCH-1:0][NUM_PASS-1:0] valid;
    cmd_class_e                       cls[NUM_SUBCH][NUM_PASS];
    bit [NUM_SUBCH-1:0][NUM_CAND-1:0] credit_out;
    bit [NUM_SUBCH-1:0][NUM_CAND-1:0] other_out;
    bit                               in_force;
    longint                           refill;                    // 1/16 pJ per cycle
    longint                           depth;                     // pJ
    longint                           ew_act;
    longint                           ew_rd;
    longint                           ew_wr;
    longint                           ew_ref_ab;
    longint                           ew_ref_sb;
  } stim_t;

  // REFERENCE MODEL
  // The credit as the specification states it: the charge of a cycle is kept for one cycle, then
  // taken with the refill of the next one, and the permit follows the updated credit.
  class credit_ref;
    longint level;  // C, 1/16 pJ
    bit     permit;
    int     credit_held;  // leave-outs that only the credit refused
    longint charge               [NUM_SUBCH];  // pJ of the passes of the last cycle

    function new();
      clear();
    endfunction

    function void clear();
      level       = 0;
      permit      = 0;
      credit_held = 0;
      foreach (charge[s]) charge[s] = 0;
    endfunction

    static function longint weight(const ref stim_t in, input cmd_class_e cls);
      case (cls)
        CLS_ACT:    return in.ew_act;
        CLS_RD:     return in.ew_rd;
        CLS_WR:     return in.ew_wr;
        CLS_REF_AB: return in.ew_ref_ab;
        CLS_REF_SB: return in.ew_ref_sb;
        default:    return 0;
      endcase
    endfunction

    // The larger of the depth and 256 cycles of the refill, at most the credit's top value
    static function longint cap(const ref stim_t in);
      longint bank = in.refill * 256;
      if (bank > -SATURATED - 1) bank = -SATURATED - 1;
      return bank > 16 * in.depth ? bank : 16 * in.depth;
    endfunction

    // Energy of the passes of one subchannel in this cycle, pJ
    static function longint energy(const ref stim_t in, input int s);
      longint sum;
      sum = 0;
      for (int l = 0; l < NUM_PASS; l++) if (in.valid[s][l]) sum += weight(in, in.cls[s][l]);
      return sum;
    endfunction

    // Clock edge at the end of the cycle
    function void advance(const ref stim_t in);
      longint next;
      if (!in.rst_n) begin
        clear();
        return;
      end

      if (!in.in_force) next = 0;
      else begin
        next = level + in.refill - 16 * (charge[0] + charge[1]);
        if (next < SATURATED) next = SATURATED;
        if (next > cap(in)) next = cap(in);
      end
      permit = !in.in_force || next >= 0;
      level  = next;

      foreach (charge[s]) charge[s] = energy(in, s);
      credit_held = $countones(in.credit_out & ~in.other_out);
    endfunction
  endclass

endpackage
