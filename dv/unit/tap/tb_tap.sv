// Unit testbench of tq_cmd_tap against a decode reference taken from the command truth table.
`include "tq_tb_idle.svh"

module tb_tap;
  import tq_pkg::*;
  import tq_tb_pkg::*;

  localparam int unsigned OP_W = 5;  // CA0..CA4
  localparam int unsigned NUM_OPS = 1 << OP_W;
  localparam int unsigned NUM_FLAGS = 4;  // CA9 and CA10
  localparam int unsigned NUM_ROWS = 18;
  localparam int unsigned NUM_CLASSES = 1 << $bits(cmd_class_e);
  localparam int unsigned HIST = 4;
  localparam int unsigned RANDOM_CYCLES = 40000;
  localparam int unsigned DEMAND_CYCLES = 4000;

  typedef logic [NUM_SUBCH-1:0][NUM_CAND-1:0] cand_bits_t;
  typedef logic [NUM_SUBCH-1:0][NUM_CAND-1:0][CA_W-1:0] cand_ca_t;
  typedef logic [NUM_SUBCH-1:0][NUM_CAND-1:0][RANK_W-1:0] cand_cs_t;
  typedef logic [NUM_SUBCH-1:0][NUM_CAND-1:0][SLOT_W-1:0] cand_slot_t;
  typedef logic [NUM_SUBCH-1:0][NUM_CAND-1:0][REQ_CLASS_W-1:0] cand_class_t;
  typedef logic [NUM_REQ_CLASSES-1:0][TENANT_W-1:0] map_t;

  // One cycle of stimulus as driven
  typedef struct packed {
    logic               live;       // rst_n high
    logic [STAMP_W-1:0] time0;      // DRAM-clock time of slot 0, when live
    cand_bits_t         valid;
    cand_ca_t           ca0;
    cand_ca_t           ca1;
    cand_cs_t           cs;
    cand_slot_t         slot;
    cand_class_t        req_class;
    map_t               map;        // active TENANT_MAP of the cycle
  } offer_t;

  // DUT
  logic        clk;
  logic        rst_n;
  cand_bits_t  sched_valid;
  cand_ca_t    sched_ca0;
  cand_ca_t    sched_ca1;
  cand_cs_t    sched_cs;
  cand_slot_t  sched_slot;
  cand_class_t sched_class;

  tq_cfg_if cfg_if ();
  tq_cand_if cand_if ();

  tq_cmd_tap u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .sched_valid(sched_valid),
      .sched_ca0  (sched_ca0),
      .sched_ca1  (sched_ca1),
      .sched_cs   (sched_cs),
      .sched_slot (sched_slot),
      .sched_class(sched_class),
      .cfg_if     (cfg_if.unit),
      .cand_if    (cand_if.tap)
  );

  tq_tb_clock u_clock (.clk(clk));

  // RANDOM NUMBERS
  longint unsigned rng;  // xorshift64 state

  // DECODE REFERENCE
  // A class keeps Verilator from inlining the table walk into every call site.
  class decode_ref;
    // Rows of the command truth table: CA0..CA4 from left to right, then CA9 and CA10 ('x' is any)
    static
    string
    row_op[NUM_ROWS] = '{
        "LLxxx",
        "HLHHH",
        "HLHHL",
        "HLLHH",
        "HLHLL",
        "HLHLH",
        "HHLLH",
        "HHLLH",
        "HHLLH",
        "HHLLH",
        "HHLHH",
        "HHLHL",
        "HHLHL",
        "HHHLH",
        "HHHLH",
        "HHHHL",
        "HHLLL",
        "HHHHH"
    };
    static
    string
    row_flags[NUM_ROWS] = '{
        "xx",
        "xx",
        "xx",
        "xx",
        "xx",
        "xx",
        "HL",
        "HH",
        "LL",
        "LH",
        "xx",
        "xL",
        "xH",
        "Hx",
        "Lx",
        "xx",
        "xx",
        "xx"
    };
    static
    cmd_class_e
    row_cls[NUM_ROWS] = '{
        CLS_ACT,
        CLS_RD,
        CLS_WR,
        CLS_WR,
        CLS_MODE,
        CLS_MODE,
        CLS_REF_AB,
        CLS_REF_SB,
        CLS_RFM_AB,
        CLS_RFM_SB,
        CLS_PRE_PB,
        CLS_PRE_AB,
        CLS_PRE_SB,
        CLS_SRE,
        CLS_PDE,
        CLS_MODE,
        CLS_MODE,
        CLS_EXIT
    };

    static function bit level_matches(byte symbol, logic value);
      if (symbol == "H") return value == 1'b1;
      if (symbol == "L") return value == 1'b0;
      return 1'b1;
    endfunction

    static function bit row_matches(int unsigned row, logic [CA_W-1:0] ca);
      for (int unsigned bit_index = 0; bit_index < OP_W; bit_index++) begin
        if (!level_matches(row_op[row][bit_index], ca[bit_index])) return 1'b0;
      end
      return level_matches(row_flags[row][0], ca[9]) && level_matches(row_flags[row][1], ca[10]);
    endfunction

    static function cmd_class_e class_of(logic [CA_W-1:0] ca);
      for (int unsigned row = 0; row < NUM_ROWS; row++) begin
        if (row_matches(row, ca)) return row_cls[row];
      end
      return CLS_UNKNOWN;
    endfunction

    static function logic [NUM_BANKS-1:0] scope_of(cmd_class_e cls, int unsigned bg,
                                                   int unsigned ba);
      logic [NUM_BANKS-1:0] scope;
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        case (cls)
          CLS_ACT, CLS_RD, CLS_WR, CLS_PRE_PB: scope[bank] = bank == 4 * bg + ba;
          CLS_REF_SB, CLS_RFM_SB, CLS_PRE_SB:  scope[bank] = bank % 4 == ba;
          default:                             scope[bank] = 1'b1;
        endcase
      end
      return scope;
    endfunction

    // Word matching a row, bits that the row leaves open taken from the given word
    static function logic [CA_W-1:0] fit_row(int unsigned row, logic [CA_W-1:0] ca);
      logic [CA_W-1:0] word = ca;
      for (int unsigned bit_index = 0; bit_index < OP_W; bit_index++) begin
        if (row_op[row][bit_index] == "H") word[bit_index] = 1'b1;
        if (row_op[row][bit_index] == "L") word[bit_index] = 1'b0;
      end
      if (row_flags[row][0] == "H") word[9] = 1'b1;
      if (row_flags[row][0] == "L") word[9] = 1'b0;
      if (row_flags[row][1] == "H") word[10] = 1'b1;
      if (row_flags[row][1] == "L") word[10] = 1'b0;
      return word;
    endfunction

    // Opcode as a bin index, CA0 as the most significant bit
    static function int unsigned op_index(logic [CA_W-1:0] ca);
      int unsigned index = 0;
      for (int unsigned bit_index = 0; bit_index < OP_W; bit_index++) begin
        index = 2 * index + int'(ca[bit_index]);
      end
      return index;
    endfunction

    static function int unsigned flag_index(logic [CA_W-1:0] ca);
      return 2 * int'(ca[9]) + int'(ca[10]);
    endfunction
  endclass

  // Word with the given opcode and CA9/CA10, every other bit random
  function automatic logic [CA_W-1:0] make_word(int unsigned op, int unsigned flags);
    logic [CA_W-1:0] ca;
    ca = CA_W'(xorshift(rng));
    for (int unsigned bit_index = 0; bit_index < OP_W; bit_index++) begin
      ca[bit_index] = op[OP_W-1-bit_index];
    end
    ca[9]  = flags[1];
    ca[10] = flags[0];
    return ca;
  endfunction

  function automatic logic [CA_W-1:0] row_word(int unsigned row);
    return decode_ref::fit_row(row, CA_W'(xorshift(rng)));
  endfunction

  // RESULTS AND COVERAGE
  int unsigned seed;
  int unsigned cycle;
  int unsigned checks;
  int unsigned mismatches;
  int unsigned class_hits[NUM_CLASSES];
  int unsigned op_hits[NUM_OPS][NUM_FLAGS];
  int unsigned slot_hits[NUM_SLOTS];
  int unsigned rank_hits[NUM_RANKS];
  int unsigned bank_hits[NUM_BANKS];
  int unsigned position_hits[NUM_SUBCH][NUM_CAND];
  int unsigned slot7_two_cycle;
  int unsigned first_offer_seen;
  int unsigned resets_in_traffic;
  int unsigned offers_in_reset;
  int unsigned checker_cycles;
  int unsigned last_offer_seen;  // offer at time 2^32 - 8, before the wrap
  int unsigned wrap_run;
  int unsigned inject;  // checker self-test instead of the regular run
  int unsigned req_class_hits[NUM_REQ_CLASSES];
  int unsigned tenant_hits[NUM_TENANTS];
  int unsigned act_count_hits[NUM_CAND+1];  // offers by activates in a subchannel
  int unsigned tenant_count_hits[NUM_CAND+1];  // tenants of an offer by their activates
  int unsigned tenant_demand_hits[NUM_TENANTS][NUM_PASS+1];
  int unsigned map_changes;
  int unsigned remapped_in_c1;  // tenant follows a map that changed after C0
  int unsigned remapped_in_c2;  // tenant keeps the C1 map although C2 has another

  function automatic void mismatch(string what, int unsigned subch, int unsigned index,
                                   longint unsigned expected, longint unsigned seen);
    if (report(mismatches)) begin
      $display("MISMATCH seed=%0d cycle=%0d subch=%0d cand=%0d %s expected=0x%0h seen=0x%0h", seed,
               cycle, subch, index, what, expected, seen);
    end
  endfunction

  // CHECK
  // Reports widen every field to 64 bits
  // verilator lint_off WIDTHEXPAND
  offer_t hist[HIST];  // indexed by cycle modulo HIST

  function automatic void check_cycle();
    offer_t offer;
    bit     kept;

    if (cycle < 2) return;
    offer = hist[(cycle-2)%HIST];
    kept  = offer.live && hist[(cycle-1)%HIST].live;

    if (kept && cand_if.now !== offer.time0) begin
      mismatch("now", 0, 0, offer.time0, cand_if.now);
    end

    for (int unsigned subch = 0; subch < NUM_SUBCH; subch++) begin
      for (int unsigned index = 0; index < NUM_CAND; index++) begin
        cand_t                  seen;
        logic        [CA_W-1:0] ca;
        cmd_class_e             cls;
        int unsigned            bg;
        int unsigned            ba;
        logic                   expect_valid;

        seen = cand_if.cand[subch][index];
        ca = offer.ca0[subch][index];
        expect_valid = kept && offer.valid[subch][index];
        checks++;

        if (seen.valid !== expect_valid) begin
          mismatch("valid", subch, index, expect_valid, seen.valid);
        end

        if (!expect_valid) begin
          if (seen.cls !== CLS_NONE) mismatch("empty cls", subch, index, CLS_NONE, seen.cls);
          if (seen.scope !== '0) mismatch("empty scope", subch, index, 0, seen.scope);
          continue;
        end

        cls = decode_ref::class_of(ca);
        bg  = int'(ca[10:8]);
        ba  = int'(ca[7:6]);

        if (seen.cls !== cls) mismatch("cls", subch, index, cls, seen.cls);
        if (seen.rank !== offer.cs[subch][index]) begin
          mismatch("rank", subch, index, offer.cs[subch][index], seen.rank);
        end
        if (seen.bg !== bg[BG_W-1:0]) mismatch("bg", subch, index, bg, seen.bg);
        if (seen.ba !== ba[BA_W-1:0]) mismatch("ba", subch, index, ba, seen.ba);
        if (seen.scope !== decode_ref::scope_of(cls, bg, ba)) begin
          mismatch("scope", subch, index, decode_ref::scope_of(cls, bg, ba), seen.scope);
        end
        if (seen.slot !== offer.slot[subch][index]) begin
          mismatch("slot", subch, index, offer.slot[subch][index], seen.slot);
        end
        if (seen.two_cycle !== (ca[1] == 1'b0)) begin
          mismatch("two_cycle", subch, index, ca[1] == 1'b0, seen.two_cycle);
        end
        if (seen.ca0 !== ca) mismatch("ca0", subch, index, ca, seen.ca0);
        if (seen.ca1 !== offer.ca1[subch][index]) begin
          mismatch("ca1", subch, index, offer.ca1[subch][index], seen.ca1);
        end
        if (seen.stamp !== offer.time0 + STAMP_W'(offer.slot[subch][index])) begin
          mismatch("stamp", subch, index, offer.time0 + STAMP_W'(offer.slot[subch][index]),
                   seen.stamp);
        end
        begin
          logic [REQ_CLASS_W-1:0] req_class;
          logic [TENANT_W-1:0] tenant;
          req_class = offer.req_class[subch][index];
          tenant = hist[(cycle-1)%HIST].map[req_class];
          if (seen.tenant !== tenant) mismatch("tenant", subch, index, tenant, seen.tenant);
          req_class_hits[req_class]++;
          tenant_hits[tenant]++;
          if (offer.map[req_class] != tenant) remapped_in_c1++;
        end

        class_hits[cls]++;
        op_hits[decode_ref::op_index(ca)][decode_ref::flag_index(ca)]++;
        slot_hits[offer.slot[subch][index]]++;
        rank_hits[offer.cs[subch][index]]++;
        bank_hits[4*bg+ba]++;
        position_hits[subch][index]++;
        if (ca[1] == 1'b0 && offer.slot[subch][index] == 3'd7) slot7_two_cycle++;
        if (offer.time0 == '0) first_offer_seen++;
        if (offer.time0 == {{(STAMP_W - SLOT_W) {1'b1}}, SLOT_W'(0)}) last_offer_seen++;
      end
    end
  endfunction

  // Checks once the inputs of the new cycle are applied: the demand of the offer in C1 with the
  // map of this cycle, and the tenants of the offer in C2, which a new map must not change.
  function automatic void check_applied();
    offer_t offer;
    offer_t in_c2;
    bit     kept;

    offer = hist[(cycle+HIST-1)%HIST];
    in_c2 = hist[(cycle+HIST-2)%HIST];
    kept  = cycle >= 2 && in_c2.live && offer.live;
    for (int unsigned subch = 0; subch < NUM_SUBCH; subch++) begin
      for (int unsigned index = 0; index < NUM_CAND; index++) begin
        logic [TENANT_W-1:0] tenant;
        tenant = offer.map[in_c2.req_class[subch][index]];
        if (!kept || !in_c2.valid[subch][index]) continue;
        if (cand_if.cand[subch][index].tenant !== tenant) begin
          mismatch("tenant in C2", subch, index, tenant, cand_if.cand[subch][index].tenant);
        end
        if (drive.map[in_c2.req_class[subch][index]] != tenant) remapped_in_c2++;
      end
    end

    for (int unsigned subch = 0; subch < NUM_SUBCH; subch++) begin
      int unsigned acts;
      int unsigned tenant_acts[NUM_TENANTS];
      acts = 0;
      foreach (tenant_acts[tenant]) tenant_acts[tenant] = 0;
      for (int unsigned index = 0; index < NUM_CAND; index++) begin
        if (offer.live && offer.valid[subch][index] && decode_ref::class_of(
                offer.ca0[subch][index]
            ) == CLS_ACT) begin
          acts++;
          tenant_acts[drive.map[offer.req_class[subch][index]]]++;
        end
      end
      checks++;
      if (cand_if.demand_act[subch] !== clip(acts)) begin
        mismatch("demand_act", subch, 0, clip(acts), cand_if.demand_act[subch]);
      end
      for (int unsigned tenant = 0; tenant < NUM_TENANTS; tenant++) begin
        if (cand_if.demand_tenant[subch][tenant] !== clip(tenant_acts[tenant])) begin
          mismatch($sformatf("demand_tenant[%0d]", tenant), subch, 0, clip(tenant_acts[tenant]),
                   cand_if.demand_tenant[subch][tenant]);
        end
        tenant_count_hits[tenant_acts[tenant]]++;
        tenant_demand_hits[tenant][clip(tenant_acts[tenant])]++;
      end
      act_count_hits[acts]++;
    end
  endfunction

  // verilator lint_on WIDTHEXPAND

  function automatic logic [ALLOW_W-1:0] clip(int unsigned count);
    return (count >= NUM_PASS) ? ALLOW_W'(NUM_PASS) : ALLOW_W'(count);
  endfunction

  // DRIVE
  offer_t          drive;
  longint unsigned next_offer;  // number of the next offer after reset, from 1

  function automatic void clear_offer();
    drive.valid = '0;
    drive.ca0   = '0;
    drive.ca1   = '0;
    drive.cs    = '0;
    drive.slot  = '0;
    drive.req_class = '0;
  endfunction

  function automatic void random_candidate(int unsigned subch, int unsigned index);
    drive.valid[subch][index] = 1'b1;
    if (xorshift_below(rng, 2) == 0)
      drive.ca0[subch][index] = row_word(xorshift_below(rng, NUM_ROWS));
    else drive.ca0[subch][index] = CA_W'(xorshift(rng));
    drive.ca1[subch][index] = CA_W'(xorshift(rng));
    drive.cs[subch][index] = RANK_W'(xorshift(rng));
    drive.slot[subch][index] = SLOT_W'(xorshift(rng));
    drive.req_class[subch][index] = REQ_CLASS_W'(xorshift(rng));
  endfunction

  // A commit that brings a new TENANT_MAP. The tap reads only the map, so the bucket timebase and
  // the other fields stay still.
  function automatic void commit_map(map_t map);
    if (map != drive.map) map_changes++;
    drive.map = map;
  endfunction

  function automatic map_t random_map(int unsigned tenants);
    map_t map;
    for (int unsigned req_class = 0; req_class < NUM_REQ_CLASSES; req_class++) begin
      map[req_class] = TENANT_W'(xorshift_below(rng, tenants));
    end
    return map;
  endfunction

  // Random candidates with the given percentage present
  function automatic void random_offer(int unsigned density);
    clear_offer();
    for (int unsigned subch = 0; subch < NUM_SUBCH; subch++) begin
      for (int unsigned index = 0; index < NUM_CAND; index++) begin
        random_candidate(subch, index);
        drive.valid[subch][index] = xorshift_below(rng, 100) < density;
      end
    end
  endfunction

  // Check the cycle that is ending, then apply the next one's inputs
  task automatic step(logic live);
    @(negedge clk);
    if (forced) begin
      release cand_if.cand;
      release cand_if.now;
      release cand_if.demand_act;
      forced = 1'b0;
    end
    check_cycle();
    if (u_dut.u_chk.seen === 1'b1) checker_cycles++;

    if (!live && hist[(cycle+HIST-1)%HIST].live && |hist[(cycle+HIST-1)%HIST].valid) begin
      resets_in_traffic++;
    end
    if (!live && |drive.valid) offers_in_reset++;

    drive.live = live;
    if (live) begin
      drive.time0 = STAMP_W'(8 * (next_offer - 1));
      next_offer++;
    end else begin
      drive.time0 = '0;
      next_offer  = 1;
    end

    rst_n                 = live;
    sched_valid           = drive.valid;
    sched_ca0             = drive.ca0;
    sched_ca1             = drive.ca1;
    sched_cs              = drive.cs;
    sched_slot            = drive.slot;
    sched_class           = drive.req_class;
    cfg_if.commit         = cycle != 0 && drive.map != hist[(cycle+HIST-1)%HIST].map;
    cfg_if.cfg.tenant_map = drive.map;
    hist[cycle%HIST]      = drive;
    #1;
    check_applied();
    cycle++;
  endtask

  // Reset with traffic on the ports, then a full offer in the first cycle after it
  task automatic reset_block(int unsigned length);
    for (int unsigned count = 0; count < length; count++) begin
      random_offer(80);
      step(1'b0);
    end
    random_offer(100);
    step(1'b1);
  endtask

  // Empty offers with no checks, to move the DRAM-clock time along quickly
  task automatic idle(int unsigned cycles);
    clear_offer();
    drive.live  = 1'b1;
    rst_n       = 1'b1;
    sched_valid = '0;
    for (int unsigned count = 0; count < cycles; count++) begin
      @(negedge clk);
      cfg_if.commit = 1'b0;
      drive.time0   = STAMP_W'(8 * (next_offer - 1));
      next_offer++;
      hist[cycle%HIST] = drive;
      cycle++;
    end
  endtask

  // SEQUENCES
  // Every opcode with every CA9/CA10, eight to an offer, walking slots and ranks
  task automatic sweep_opcodes();
    int unsigned count = 0;
    for (int unsigned op = 0; op < NUM_OPS; op++) begin
      for (int unsigned flags = 0; flags < NUM_FLAGS; flags++) begin
        int unsigned subch = (count / NUM_CAND) % NUM_SUBCH;
        int unsigned index = count % NUM_CAND;
        if (count % (NUM_SUBCH * NUM_CAND) == 0) clear_offer();
        random_candidate(subch, index);
        drive.ca0[subch][index]  = make_word(op, flags);
        drive.slot[subch][index] = SLOT_W'(count);
        drive.cs[subch][index]   = RANK_W'(count / NUM_SLOTS);
        count++;
        if (count % (NUM_SUBCH * NUM_CAND) == 0) step(1'b1);
      end
    end
  endtask

  // Every bank of every rank with a one-bank or a same-bank command
  task automatic sweep_banks();
    int unsigned count = 0;
    int unsigned rows[5] = '{0, 1, 2, 10, 7};  // ACT, RD, WR, PREpb, REFsb
    for (int unsigned rank = 0; rank < NUM_RANKS; rank++) begin
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        int unsigned            subch = (count / NUM_CAND) % NUM_SUBCH;
        int unsigned            index = count % NUM_CAND;
        logic        [CA_W-1:0] ca;
        if (count % (NUM_SUBCH * NUM_CAND) == 0) clear_offer();
        random_candidate(subch, index);
        ca = row_word(rows[count%5]);
        ca[10:8] = 3'(bank / 4);
        ca[7:6] = 2'(bank % 4);
        drive.ca0[subch][index] = ca;
        drive.cs[subch][index] = RANK_W'(rank);
        drive.slot[subch][index] = SLOT_W'(count + rank);
        count++;
        if (count % (NUM_SUBCH * NUM_CAND) == 0) step(1'b1);
      end
    end
  endtask

  // Two-cycle commands in slot 7 in every position
  task automatic slot7_two_cycle_offers();
    int unsigned rows[4] = '{0, 1, 2, 4};  // ACT, RD, WR, MRW
    for (int unsigned count = 0; count < 4; count++) begin
      clear_offer();
      for (int unsigned subch = 0; subch < NUM_SUBCH; subch++) begin
        for (int unsigned index = 0; index < NUM_CAND; index++) begin
          random_candidate(subch, index);
          drive.ca0[subch][index]  = row_word(rows[(count+index)%4]);
          drive.slot[subch][index] = 3'd7;
        end
      end
      step(1'b1);
    end
  endtask

  // Random traffic with the occasional reset, some of them one cycle long
  task automatic random_traffic(int unsigned cycles);
    int unsigned density = 50;
    for (int unsigned count = 0; count < cycles; count++) begin
      if (xorshift_below(rng, 256) == 0) density = xorshift_below(rng, 101);
      if (xorshift_below(rng, 64) == 0) commit_map(random_map(NUM_TENANTS));
      if (xorshift_below(rng, 2000) == 0) begin
        reset_block(1 + xorshift_below(rng, 4));
      end else if (xorshift_below(rng, 4000) == 0) begin
        random_offer(100);
        step(1'b1);
        reset_block(1);
      end else begin
        random_offer(density);
        step(1'b1);
      end
    end
  endtask

  // Offers of activates, with classes on few tenants so that one tenant can have up to four
  function automatic void activate_offer(int unsigned act_pct, int unsigned classes);
    clear_offer();
    for (int unsigned subch = 0; subch < NUM_SUBCH; subch++) begin
      for (int unsigned index = 0; index < NUM_CAND; index++) begin
        random_candidate(subch, index);
        drive.valid[subch][index] = xorshift_below(rng, 100) < 90;
        if (xorshift_below(rng, 100) < act_pct) drive.ca0[subch][index] = row_word(0);
        drive.req_class[subch][index] = REQ_CLASS_W'(xorshift_below(rng, classes));
      end
    end
  endfunction

  task automatic demand_offers(int unsigned cycles);
    for (int unsigned count = 0; count < cycles; count++) begin
      if (count % 16 == 0) commit_map(random_map(1 + xorshift_below(rng, NUM_TENANTS)));
      activate_offer(40 + xorshift_below(rng, 61), 1 + xorshift_below(rng, NUM_REQ_CLASSES));
      step(xorshift_below(rng, 300) != 0);
    end
  endtask

  // A commit in each stage of one offer: C0 and C1 change its tenant, C2 does not
  task automatic remap_stages();
    map_t first;
    map_t second;
    for (int unsigned stage = 0; stage < 3; stage++) begin
      first = random_map(NUM_TENANTS);
      for (int unsigned req_class = 0; req_class < NUM_REQ_CLASSES; req_class++) begin
        second[req_class] = first[req_class] + 1'b1;
      end
      commit_map(first);
      activate_offer(100, NUM_REQ_CLASSES);
      if (stage == 0) commit_map(second);
      step(1'b1);
      clear_offer();
      if (stage == 1) commit_map(second);
      step(1'b1);
      if (stage == 2) commit_map(second);
      step(1'b1);
      step(1'b1);
    end
  endtask

  // CHECKER SELF-TEST
  // Each fault is forced onto cand_if right after the comparison of one cycle and released before
  // the next, so only the checker sees it.
  typedef enum int unsigned {
    FAULT_CLASS,
    FAULT_STAMP,
    FAULT_VALID,
    FAULT_NOW,
    FAULT_SCOPE,
    FAULT_EMPTY,
    FAULT_OFFER,
    FAULT_RESET,
    FAULT_TENANT,
    FAULT_DEMAND,
    NUM_FAULTS
  } fault_e;

  bit                                        forced;
  cand_t       [NUM_SUBCH-1:0][NUM_CAND-1:0] fault_cand;
  logic        [  STAMP_W-1:0]               fault_now;
  logic        [NUM_SUBCH-1:0][ ALLOW_W-1:0] fault_demand;
  int unsigned                               faults_missed;
  int unsigned                               false_alarms;

  task automatic force_fault(fault_e fault);
    fault_cand   = cand_if.cand;
    fault_now    = cand_if.now;
    fault_demand = cand_if.demand_act;
    case (fault)
      FAULT_CLASS: fault_cand[0][1].cls = CLS_NONE;
      FAULT_STAMP: fault_cand[1][2].stamp[0] = ~fault_cand[1][2].stamp[0];
      FAULT_VALID: fault_cand[1][3].valid = 1'b0;
      FAULT_NOW: fault_now = fault_now + STAMP_W'(NUM_SLOTS);
      FAULT_SCOPE:
      fault_cand[0][0].scope = {fault_cand[0][0].scope[0], fault_cand[0][0].scope[31:1]};
      FAULT_EMPTY: fault_cand[1][0].scope[5] = 1'b1;
      FAULT_OFFER: fault_cand[0][3].ca1[13] = ~fault_cand[0][3].ca1[13];
      FAULT_TENANT: fault_cand[1][1].tenant = fault_cand[1][1].tenant + 1'b1;
      FAULT_DEMAND: fault_demand[1] = fault_demand[1] + 1'b1;
      default: fault_cand[0][2].valid = 1'b1;
    endcase
    force cand_if.cand = fault_cand;
    force cand_if.now = fault_now;
    force cand_if.demand_act = fault_demand;
    forced = 1'b1;
  endtask

  task automatic checker_self_test();
    $display("checker self-test: the assertion errors below are expected");
    for (int unsigned fault = 0; fault <= NUM_FAULTS; fault++) begin
      int unsigned fired_before;

      // A reset brings the checker history back in step after the previous fault
      commit_map(random_map(NUM_TENANTS));
      reset_block(1);
      u_dut.u_chk.failures = 0;
      for (int unsigned count = 0; count < 3; count++) begin
        random_offer(100);
        if (fault == FAULT_EMPTY) drive.valid[1][0] = 1'b0;
        // A rotated scope must differ from the decoded one, which a rank-wide scope would not
        if (fault == FAULT_SCOPE) drive.ca0[0][0] = row_word(1);
        step(1'b1);
      end
      if (u_dut.u_chk.failures != 0) begin
        false_alarms++;
        $display("checker self-test: failure reported with no fault");
      end
      if (fault == NUM_FAULTS) break;

      if (fault == FAULT_RESET) begin
        step(1'b0);
        step(1'b0);
      end
      fired_before = u_dut.u_chk.failures;
      force_fault(fault_e'(fault));
      random_offer(100);
      step(1'b1);
      // The checker compares a demand with the offer that reaches C2 one cycle later
      if (fault == FAULT_DEMAND) begin
        random_offer(100);
        step(1'b1);
      end
      if (u_dut.u_chk.failures == fired_before) begin
        faults_missed++;
        $display("checker self-test: %s not reported", fault_e'(fault));
      end
    end
  endtask

  // COVERAGE
  function automatic int unsigned uncovered();
    int unsigned holes = 0;
    for (int unsigned cls = int'(CLS_ACT); cls <= int'(CLS_UNKNOWN); cls++) begin
      if (class_hits[cls] == 0) begin
        $display("HOLE class %s", cmd_class_e'(cls));
        holes++;
      end
    end
    for (int unsigned op = 0; op < NUM_OPS; op++) begin
      for (int unsigned flags = 0; flags < NUM_FLAGS; flags++) begin
        if (op_hits[op][flags] == 0) begin
          $display("HOLE opcode %05b flags %02b", op, flags);
          holes++;
        end
      end
    end
    foreach (slot_hits[slot]) if (slot_hits[slot] == 0) holes++;
    foreach (rank_hits[rank]) if (rank_hits[rank] == 0) holes++;
    foreach (bank_hits[bank]) if (bank_hits[bank] == 0) holes++;
    foreach (position_hits[subch, index]) if (position_hits[subch][index] == 0) holes++;
    if (slot7_two_cycle == 0) holes++;
    if (first_offer_seen == 0) holes++;
    if (resets_in_traffic < 2) holes++;
    if (offers_in_reset == 0) holes++;
    if (checker_cycles == 0) holes++;
    if (wrap_run != 0 && last_offer_seen == 0) holes++;
    foreach (req_class_hits[req_class]) begin
      if (req_class_hits[req_class] == 0) begin
        $display("HOLE request class %0d", req_class);
        holes++;
      end
    end
    foreach (tenant_hits[tenant]) begin
      if (tenant_hits[tenant] == 0) begin
        $display("HOLE tenant %0d", tenant);
        holes++;
      end
    end
    foreach (act_count_hits[count]) begin
      if (act_count_hits[count] == 0) begin
        $display("HOLE offer with %0d activates", count);
        holes++;
      end
    end
    foreach (tenant_count_hits[count]) begin
      if (tenant_count_hits[count] == 0) begin
        $display("HOLE tenant with %0d activates in an offer", count);
        holes++;
      end
    end
    foreach (tenant_demand_hits[tenant, demand]) begin
      if (tenant_demand_hits[tenant][demand] == 0) begin
        $display("HOLE tenant %0d with demand %0d", tenant, demand);
        holes++;
      end
    end
    if (map_changes < 2 || remapped_in_c1 == 0 || remapped_in_c2 == 0) begin
      $display("HOLE map changes %0d, remapped in C1 %0d, in C2 %0d", map_changes, remapped_in_c1,
               remapped_in_c2);
      holes++;
    end
    return holes;
  endfunction

  // MAIN
  initial begin
    int unsigned holes;
    int unsigned failures;
    bit          passed;

    seed = count_from_args("seed", 1);
    wrap_run = count_from_args("wrap", 0);
    inject = count_from_args("inject", 0);
    rng = {32'h9E37_79B9, seed} ^ 64'h2545_F491_4F6C_DD1D;
    if (rng == 0) rng = 1;

    rst_n             = 1'b0;
    sched_valid       = '0;
    sched_ca0         = '0;
    sched_ca1         = '0;
    sched_cs          = '0;
    sched_slot        = '0;
    sched_class       = '0;
    `TQ_TB_IDLE_CFG(cfg_if)
    next_offer        = 1;
    cycle             = 0;
    clear_offer();
    drive.map = '0;
    foreach (hist[entry]) hist[entry] = '0;
    forced = 1'b0;

    if (inject != 0) begin
      checker_self_test();
      passed = mismatches == 0 && faults_missed == 0 && false_alarms == 0 && checks > 0;
      $display(
          "test_tap seed=%0d mode=inject faults=%0d missed=%0d false_alarms=%0d mismatches=%0d %s",
          seed, NUM_FAULTS, faults_missed, false_alarms, mismatches, passed ? "PASS" : "FAIL");
      end_run(passed, "tb_tap");
    end

    reset_block(4);
    sweep_opcodes();
    sweep_banks();
    slot7_two_cycle_offers();
    reset_block(2);
    remap_stages();
    demand_offers(DEMAND_CYCLES);
    random_traffic(RANDOM_CYCLES);
    reset_block(1);
    sweep_opcodes();

    // Optional run across the wrap of the DRAM-clock time, about 2^29 cycles
    if (wrap_run != 0) begin
      idle(int'((1 << (STAMP_W - SLOT_W)) - next_offer - 32));
      for (int unsigned count = 0; count < 64; count++) begin
        random_offer(100);
        step(1'b1);
      end
    end

    for (int unsigned count = 0; count < 4; count++) begin
      clear_offer();
      step(1'b1);
    end

    holes = uncovered();
    failures = u_dut.u_chk.failures;
    passed = mismatches == 0 && failures == 0 && holes == 0 && checks > 0;
    $display("test_tap seed=%0d cycles=%0d candidates=%0d mismatches=%0d checker=%0d holes=%0d %s",
             seed, cycle, checks, mismatches, failures, holes, passed ? "PASS" : "FAIL");
    end_run(passed, "tb_tap");
  end

endmodule
