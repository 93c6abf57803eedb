// CONCRETE COMMANDS
typedef enum int {
  OP_ACT, OP_RD, OP_WR, OP_WRP, OP_MRW, OP_MRR, OP_REFAB, OP_REFSB, OP_RFMAB, OP_RFMSB,
  OP_PREPB, OP_PREAB, OP_PRESB, OP_SRE, OP_PDE, OP_MPC, OP_VREF, OP_NOP, OP_RSV2, OP_RSV1
} tq_op_e;

typedef enum int {ST_NEW, ST_FLIGHT, ST_LEFT, ST_DONE} tq_cmd_state_e;

typedef enum int {PS_ACTIVE, PS_PD, PS_SR} tq_pstate_e;

localparam longint T_PAST = -64'sd100000;
localparam longint T_NEVER = 64'sh7FFF_FFFF_FFFF;
localparam bit [NUM_BANKS-1:0] ALL_BANKS = '1;

// DECODE (command truth table of the interface specification)
function automatic cmd_class_e tq_decode(logic [CA_W-1:0] ca);
  logic [2:0] op = {ca[2], ca[3], ca[4]};
  if (!ca[0] && !ca[1]) return CLS_ACT;
  if (!ca[0] && ca[1]) return CLS_UNKNOWN;
  if (ca[0] && !ca[1]) begin
    case (op)
      3'b111: return CLS_RD;
      3'b110, 3'b011: return CLS_WR;
      3'b100, 3'b101: return CLS_MODE;
      default: return CLS_UNKNOWN;
    endcase
  end
  case (op)
    3'b001: begin
      if (ca[CA_REF_NOT_RFM]) return ca[CA_SAME_BANK] ? CLS_REF_SB : CLS_REF_AB;
      return ca[CA_SAME_BANK] ? CLS_RFM_SB : CLS_RFM_AB;
    end
    3'b011: return CLS_PRE_PB;
    3'b010: return ca[CA_SAME_BANK] ? CLS_PRE_SB : CLS_PRE_AB;
    3'b101: return ca[CA_SRE_NOT_PDE] ? CLS_SRE : CLS_PDE;
    3'b110, 3'b000: return CLS_MODE;
    3'b111: return CLS_EXIT;
    default: return CLS_UNKNOWN;
  endcase
endfunction

function automatic bit tq_two_cycle(logic [CA_W-1:0] ca);
  return !ca[1];
endfunction

function automatic logic [NUM_BANKS-1:0] tq_scope(cmd_class_e cls, logic [CA_W-1:0] ca);
  int ba = int'(ca[CA_BA_LSB+:BA_W]);
  int bg = int'(ca[CA_BG_LSB+:BG_W]);
  logic [NUM_BANKS-1:0] s = '0;
  case (cls)
    CLS_ACT, CLS_RD, CLS_WR, CLS_PRE_PB: s[BANKS_PER_BG*bg+ba] = 1'b1;
    CLS_REF_SB, CLS_RFM_SB, CLS_PRE_SB:
      for (int g = 0; g < NUM_BG; g++) s[BANKS_PER_BG*g+ba] = 1'b1;
    default: s = '1;
  endcase
  return s;
endfunction

function automatic bit tq_exempt_class(cmd_class_e cls);
  return !(cls inside {CLS_ACT, CLS_RD, CLS_WR});
endfunction

function automatic string tq_out_name(outcome_e o);
  case (o)
    OUT_NONE: return "NONE";
    OUT_PASS: return "PASS";
    OUT_PASS_FORCED: return "PASS_FORCED";
    OUT_HELD: return "HELD";
    OUT_ORDER: return "ORDER";
    OUT_WIDTH: return "WIDTH";
    OUT_TIMING: return "TIMING";
    OUT_RAA: return "RAA";
    OUT_THROTTLE: return "THROTTLE";
    OUT_RESET: return "RESET";
    default: return "?";
  endcase
endfunction

function automatic cmd_class_e tq_op_class(tq_op_e op);
  case (op)
    OP_ACT: return CLS_ACT;
    OP_RD: return CLS_RD;
    OP_WR, OP_WRP: return CLS_WR;
    OP_MRW, OP_MRR, OP_MPC, OP_VREF: return CLS_MODE;
    OP_REFAB: return CLS_REF_AB;
    OP_REFSB: return CLS_REF_SB;
    OP_RFMAB: return CLS_RFM_AB;
    OP_RFMSB: return CLS_RFM_SB;
    OP_PREPB: return CLS_PRE_PB;
    OP_PREAB: return CLS_PRE_AB;
    OP_PRESB: return CLS_PRE_SB;
    OP_SRE: return CLS_SRE;
    OP_PDE: return CLS_PDE;
    OP_NOP: return CLS_EXIT;
    default: return CLS_UNKNOWN;
  endcase
endfunction

// REQUEST AND COMMAND
class tq_req;
  int row;
  bit write;
  int req_class;
endclass

class tq_cmd;
  static int unsigned next_id = 1;
  static int unsigned seq_count = 1;

  int unsigned id;
  int unsigned seq;  // program order of its subchannel
  int sub;
  tq_op_e op;
  logic [CA_W-1:0] ca0, ca1;
  int rank;
  cmd_class_e cls;
  bit two_cycle;
  int bg, ba;
  logic [NUM_BANKS-1:0] scope;
  bit ap;
  int row;
  int req_class;  // request class on sched_class_i, read by the block for activates only

  // scheduler bookkeeping
  tq_cmd_state_e state = ST_NEW;
  int slot, pos;
  longint offer_cycle;
  longint first_offer = -1;
  longint first_throttle = -1;
  string trace;  // offers and outcomes since the first throttle leave-out
  int offers;
  tq_req req;
  bit directed;

  function new();
    id = next_id++;
  endfunction

  function longint when();
    return 8 * offer_cycle + slot;
  endfunction

  function int bank();
    return BANKS_PER_BG * bg + ba;
  endfunction

  function bit overlaps(tq_cmd other);
    return overlaps_scope(other.rank, other.scope);
  endfunction

  function bit overlaps_scope(int r, logic [NUM_BANKS-1:0] banks);
    return r == rank && (banks & scope) != '0;
  endfunction

  function string image();
    return $sformatf("%s r%0d bg%0d ba%0d ca0=%h ca1=%h", op.name(), rank, bg, ba, ca0, ca1);
  endfunction
endclass

// ENCODE
// Build the CA words of a command. Bits that the decoder ignores are random, so the path is
// seen to carry them unchanged.
function automatic tq_cmd tq_encode(tq_op_e op, int sub, int rank, int bg = 0, int ba = 0,
                                    int row = 0, bit ap = 0);
  tq_cmd c = new();
  logic [CA_W-1:0] w0 = CA_W'($urandom);
  logic [CA_W-1:0] w1 = CA_W'($urandom);

  // A rank or bank group beyond the build's sizes would alias onto a smaller one in the CA words
  if (rank < 0 || rank >= NUM_RANKS || bg < 0 || bg >= NUM_BG || ba < 0 || ba >= BANKS_PER_BG)
    $fatal(1, "%s to rank %0d, bank group %0d, bank %0d of subchannel %0d beyond the sizes",
           op.name(), rank, bg, ba, sub);

  c.op = op;
  c.sub = sub;
  c.rank = rank;
  c.bg = bg;
  c.ba = ba;
  c.row = row;
  c.ap = ap;
  w0[CA_BA_LSB+:BA_W] = BA_W'(ba);
  w0[CA_BG_LSB+:BG_W] = BG_W'(bg);
  case (op)
    OP_ACT: begin
      w0[1:0] = 2'b00;
      w0[5:2] = row[3:0];
      w1[11:0] = row[15:4];
    end
    OP_RD, OP_WR, OP_WRP: begin
      w0[1:0] = 2'b01;
      case (op)
        OP_RD: {w0[2], w0[3], w0[4]} = 3'b111;
        OP_WR: {w0[2], w0[3], w0[4]} = 3'b110;
        default: {w0[2], w0[3], w0[4]} = 3'b011;
      endcase
      w1[10] = !ap;
    end
    OP_MRW: begin w0[1:0] = 2'b01; {w0[2], w0[3], w0[4]} = 3'b100; end
    OP_MRR: begin w0[1:0] = 2'b01; {w0[2], w0[3], w0[4]} = 3'b101; end
    OP_REFAB, OP_REFSB, OP_RFMAB, OP_RFMSB: begin
      w0[1:0] = 2'b11;
      {w0[2], w0[3], w0[4]} = 3'b001;
      w0[CA_REF_NOT_RFM] = op inside {OP_REFAB, OP_REFSB};
      w0[CA_SAME_BANK] = op inside {OP_REFSB, OP_RFMSB};
    end
    OP_PREPB: begin w0[1:0] = 2'b11; {w0[2], w0[3], w0[4]} = 3'b011; end
    OP_PREAB, OP_PRESB: begin
      w0[1:0] = 2'b11;
      {w0[2], w0[3], w0[4]} = 3'b010;
      w0[CA_SAME_BANK] = op == OP_PRESB;
    end
    OP_SRE, OP_PDE: begin
      w0[1:0] = 2'b11;
      {w0[2], w0[3], w0[4]} = 3'b101;
      w0[CA_SRE_NOT_PDE] = op == OP_SRE;
    end
    OP_MPC: begin w0[1:0] = 2'b11; {w0[2], w0[3], w0[4]} = 3'b110; end
    OP_VREF: begin w0[1:0] = 2'b11; {w0[2], w0[3], w0[4]} = 3'b000; end
    OP_NOP: begin w0[1:0] = 2'b11; {w0[2], w0[3], w0[4]} = 3'b111; end
    OP_RSV2: begin
      // H L with CA2..CA4 of L L L, L L H or L H L
      w0[1:0] = 2'b01;
      w0[2] = 1'b0;
      if (w0[3]) w0[4] = 1'b0;
    end
    default: begin
      // L H with anything after, or H H H L L
      if (w0[5]) w0[1:0] = 2'b10;
      else begin w0[1:0] = 2'b11; {w0[2], w0[3], w0[4]} = 3'b100; end
    end
  endcase
  c.ca0 = w0;
  c.ca1 = w1;
  c.cls = tq_op_class(op);
  c.two_cycle = op inside {OP_ACT, OP_RD, OP_WR, OP_WRP, OP_MRW, OP_MRR, OP_RSV2} ||
                (op == OP_RSV1 && !w0[1]);
  case (op)
    OP_ACT, OP_RD, OP_WR, OP_WRP, OP_PREPB: c.scope = NUM_BANKS'(1) << (BANKS_PER_BG * bg + ba);
    OP_REFSB, OP_RFMSB, OP_PRESB: begin
      c.scope = '0;
      for (int g = 0; g < NUM_BG; g++) c.scope[BANKS_PER_BG*g+ba] = 1'b1;
    end
    default: c.scope = '1;
  endcase
  if (op inside {OP_REFAB, OP_RFMAB, OP_PREAB, OP_SRE, OP_PDE, OP_MRW, OP_MRR, OP_MPC, OP_VREF,
                 OP_NOP, OP_RSV1, OP_RSV2}) begin
    c.bg = int'(w0[CA_BG_LSB+:BG_W]);
    c.ba = int'(w0[CA_BA_LSB+:BA_W]);
  end
  return c;
endfunction

// DDR5-5120 TIMING (DRAM clocks)
class tq_ddr5_timing;
  int tRCD = 42, tRP = 42, tRAS = 82, tRC = 124;
  int CL = 42, CWL = 40, tBL = 8;
  int tCCD_S = 8, tCCD_L = 13, tCCD_L_WR = 52, tCCD_R = 10;
  int tRRD_S = 8, tRRD_L = 13, tFAW = 32;
  int tRTP = 20, tWR = 77, tWTR_S = 7, tWTR_L = 26;
  int tRFC = 756, tRFCsb = 333, tREFI = 9984;
  int tMRD = 36, tXP = 20, tPD = 20, tCKESR = 24, tXS = 782;

  function int rd_to_wr();
    return CL + tBL + 2 - CWL;
  endfunction

  function int wr_to_pre();
    return CWL + tBL + tWR;
  endfunction

  function tq_ddr5_timing copy();
    tq_ddr5_timing t = new();
    t.tRCD = tRCD; t.tRP = tRP; t.tRAS = tRAS; t.tRC = tRC;
    t.CL = CL; t.CWL = CWL; t.tBL = tBL;
    t.tCCD_S = tCCD_S; t.tCCD_L = tCCD_L; t.tCCD_L_WR = tCCD_L_WR; t.tCCD_R = tCCD_R;
    t.tRRD_S = tRRD_S; t.tRRD_L = tRRD_L; t.tFAW = tFAW;
    t.tRTP = tRTP; t.tWR = tWR; t.tWTR_S = tWTR_S; t.tWTR_L = tWTR_L;
    t.tRFC = tRFC; t.tRFCsb = tRFCsb; t.tREFI = tREFI;
    t.tMRD = tMRD; t.tXP = tXP; t.tPD = tPD; t.tCKESR = tCKESR; t.tXS = tXS;
    return t;
  endfunction
endclass

// TEST CONFIGURATION
class tq_cmd_cfg;
  int unsigned seed = 1;

  // compare responses, PHY lanes and the pull-in hint with the reference model every cycle; off
  // for runs whose permits follow the power loop
  bit exact = 1'b1;

  // run length in cycles
  longint traffic_cycles = 20000;
  longint budget_cycles = 80000;
  int watchdog = 3000;

  // offer density
  int density = 4;       // most candidates in one offer
  int p_full = 50;       // percent of offers that try for the full density
  int p_idle = 5;        // percent of offers left empty
  int p_shuffle = 10;    // percent of offers whose candidates are not in program order

  // traffic mix, in percent unless noted
  int req_rate = 70;     // chance of a new request per cycle and subchannel
  int req_burst = 2;     // requests drawn when one arrives
  int p_write = 35;
  int p_row_hit = 55;
  int p_ap = 25;
  int p_wrp = 10;
  int rank_mask = (1 << NUM_RANKS) - 1;  // ranks that receive requests
  int p_refsb = 30;      // same-bank instead of all-bank refresh
  int p_ref_early = 2;   // per cycle, refresh a rank that owes one before it is urgent
  bit ref_lazy = 0;      // refresh only when urgent
  int p_rule5 = 50;      // drop a left-out activate when its rank owes refresh
  int p_preab = 30;      // close a rank with PREab rather than per-bank precharges
  int rfm_after = 40;    // activates to a rank between refresh management commands (0 = never)
  int p_rfmsb = 50;
  int p_pd = 2;          // per cycle of an idle rank
  int p_sr = 1;
  int pd_min = 4, pd_max = 60;
  int sr_min = 40, sr_max = 140;
  int p_mode = 0;        // per mille per cycle and rank
  int p_unknown = 0;     // per mille per cycle and rank
  int p_nop = 0;         // per mille per cycle and rank
  int max_plan = 40;
  bit filler = 0;        // pad offers with precharges of idle banks
  bit no_overlap = 0;    // never offer a command beside an overlapping one in flight
  bit act_quiet = 0;     // no activate in the first 255 DRAM clocks after reset

  // request classes: weight of each class in the mix, drawn from a generator of their own so the
  // rest of the traffic is the same whatever the mix
  int class_weight[NUM_REQ_CLASSES];
  int unsigned class_state;
  bit class_seeded;

  // refresh bookkeeping
  int trefi_cycles = 1248;
  int sched_postpone = 4;
  int dram_postpone = 4;
  int dram_pullin = 4;
  int ref_offset[NUM_SUBCH][NUM_RANKS];

  // timing of the scheduler, of the DRAM and of the block
  tq_ddr5_timing sched_tm = new();
  tq_ddr5_timing dram_tm = new();

  function new();
    foreach (ref_offset[s, r]) ref_offset[s][r] = $urandom_range(trefi_cycles - 1, 50);
    foreach (class_weight[k]) class_weight[k] = 1;
  endfunction

  function void set_class_mix(int weight[NUM_REQ_CLASSES]);
    class_weight = weight;
  endfunction

  // Class of a new request or command, weighted by the mix (xorshift32)
  function int draw_class();
    int total = 0, pick;
    foreach (class_weight[k]) total += class_weight[k];
    if (!class_seeded) begin
      class_state = 32'h9E37_79B9 ^ (seed * 32'h85EB_CA6B);
      if (class_state == 0) class_state = 1;
      class_seeded = 1'b1;
    end
    class_state ^= class_state << 13;
    class_state ^= class_state >> 17;
    class_state ^= class_state << 5;
    if (total <= 0) return 0;
    pick = int'(class_state % total);
    foreach (class_weight[k]) begin
      if (pick < class_weight[k]) return k;
      pick -= class_weight[k];
    end
    return 0;
  endfunction

  // Scheduler activate timing looser than the block's, the DRAM has the block's values
  function void set_loose(int faw, int rrd_s, int rrd_l);
    sched_tm.tFAW = 16;
    sched_tm.tRRD_S = 8;
    sched_tm.tRRD_L = 8;
    dram_tm.tFAW = faw;
    dram_tm.tRRD_S = rrd_s;
    dram_tm.tRRD_L = rrd_l;
  endfunction
endclass

// ONE OFFER AS DRIVEN
class tq_offer;
  longint cycle;
  bit rst_n;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0]             valid;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][CA_W-1:0]   ca0;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][CA_W-1:0]   ca1;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][RANK_W-1:0] cs;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][SLOT_W-1:0] slot;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0][REQ_CLASS_W-1:0] req_class;
  tq_cmd cmd[NUM_SUBCH][NUM_CAND];

  function new(longint cycle);
    this.cycle = cycle;
    valid = '0;
    for (int s = 0; s < NUM_SUBCH; s++) begin
      for (int j = 0; j < NUM_CAND; j++) begin
        ca0[s][j] = CA_W'($urandom);
        ca1[s][j] = CA_W'($urandom);
        cs[s][j] = RANK_W'($urandom);
        slot[s][j] = SLOT_W'($urandom);
        // Classes of empty positions come from the words above rather than from a draw of their
        // own, which would move every later draw of the test's random sequence
        req_class[s][j] = REQ_CLASS_W'(ca0[s][j] ^ (ca1[s][j] >> 4));
      end
    end
  endfunction

  function void put(int s, int j, tq_cmd c);
    cmd[s][j] = c;
    valid[s][j] = 1'b1;
    ca0[s][j] = c.ca0;
    ca1[s][j] = c.ca1;
    cs[s][j] = RANK_W'(c.rank);
    slot[s][j] = SLOT_W'(c.slot);
    req_class[s][j] = REQ_CLASS_W'(c.req_class);
  endfunction

  function int count(int s);
    int n = 0;
    for (int j = 0; j < NUM_CAND; j++) n += valid[s][j];
    return n;
  endfunction
endclass

// OUTPUTS OF ONE CYCLE
class tq_outputs;
  logic [NUM_SUBCH-1:0][NUM_CAND-1:0]             accept;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0]             valid;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][CA_W-1:0]   ca0;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][CA_W-1:0]   ca1;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][RANK_W-1:0] cs;
  logic [NUM_SUBCH-1:0][NUM_PASS-1:0][SLOT_W-1:0] slot;

  function void clear();
    accept = '0;
    valid = '0;
    ca0 = '0;
    ca1 = '0;
    cs = '0;
    slot = '0;
  endfunction
endclass
