// CASE FILES
// The cycle tables of dv/tests/cases are replayed at the gate: cycle c is the offer made in
// cycle c after the reset, decided two cycles later. Permits are open except where the expected
// outcome is TIMING, RAA or THROTTLE, which are set up by closing the matching permit.
typedef struct {
  longint          cycle;
  int              sub;
  int              pos;
  cmd_class_e      cls;
  bit              two_cycle;
  int              rank;
  int              bg;
  int              ba;
  int              slot;
  string           wanted;
  int              line_no;
  bit              raw;
  logic [CA_W-1:0] ca0;
  logic [CA_W-1:0] ca1;
} case_line_t;

int unsigned case_errors;
int unsigned case_checks;
int unsigned case_files;

function automatic bit class_of(string name, output cmd_class_e cls, output bit two_cycle);
  two_cycle = 1'b0;
  case (name)
    "ACT": begin
      cls = CLS_ACT;
      two_cycle = 1'b1;
    end
    "RD", "RDA": begin
      cls = CLS_RD;
      two_cycle = 1'b1;
    end
    "WR", "WRA", "WRP": begin
      cls = CLS_WR;
      two_cycle = 1'b1;
    end
    "MRW", "MRR": begin
      cls = CLS_MODE;
      two_cycle = 1'b1;
    end
    "MPC", "VREF": cls = CLS_MODE;
    "REFAB": cls = CLS_REF_AB;
    "REFSB": cls = CLS_REF_SB;
    "RFMAB": cls = CLS_RFM_AB;
    "RFMSB": cls = CLS_RFM_SB;
    "PREPB": cls = CLS_PRE_PB;
    "PREAB": cls = CLS_PRE_AB;
    "PRESB": cls = CLS_PRE_SB;
    "SRE": cls = CLS_SRE;
    "PDE": cls = CLS_PDE;
    "NOP": cls = CLS_EXIT;
    "RSV1": cls = CLS_UNKNOWN;
    "RSV2": begin
      cls = CLS_UNKNOWN;
      two_cycle = 1'b1;
    end
    default: return 0;
  endcase
  return 1;
endfunction

// Class of a first CA word, from the decode table of the specification
function automatic cmd_class_e decode_class(logic [CA_W-1:0] ca);
  case ({
    ca[0], ca[1]
  })
    2'b00:   return CLS_ACT;
    2'b10: begin
      case (ca[4:2])
        3'b111:         return CLS_RD;
        3'b011:         return CLS_WR;
        3'b110:         return CLS_WR;
        3'b001, 3'b101: return CLS_MODE;
        default:        return CLS_UNKNOWN;
      endcase
    end
    2'b11: begin
      case (ca[4:2])
        3'b100:
        return ca[9] ? (ca[10] ? CLS_REF_SB : CLS_REF_AB) : (ca[10] ? CLS_RFM_SB : CLS_RFM_AB);
        3'b110: return CLS_PRE_PB;
        3'b010: return ca[10] ? CLS_PRE_SB : CLS_PRE_AB;
        3'b101: return ca[9] ? CLS_SRE : CLS_PDE;
        3'b011: return CLS_MODE;
        3'b000: return CLS_MODE;
        3'b111: return CLS_EXIT;
        default: return CLS_UNKNOWN;
      endcase
    end
    default: return CLS_UNKNOWN;
  endcase
endfunction

function automatic void case_fail(string path, int line_no, string text);
  if (report(case_errors)) $display("CASE %s line %0d: %s", path, line_no, text);
endfunction

function automatic bit high_at(longint at, const ref longint reset_at[$],
                               const ref int reset_len[$]);
  if (at < 0) return 0;
  foreach (reset_at[i]) begin
    if (at >= reset_at[i] && at < reset_at[i] + longint'(reset_len[i])) return 0;
  end
  return 1;
endfunction

task automatic replay_case(string path);
  case_line_t lines      [$];
  longint     reset_at   [$];
  int         reset_len  [$];
  longint     last_cycle;
  int         fd;
  int         line_no;
  string      text;
  fd = $fopen(path, "r");
  if (fd == 0) begin
    case_fail(path, 0, "cannot be opened");
    return;
  end
  case_files++;
  line_no = 0;
  last_cycle = 0;
  while ($fgets(
      text, fd
  ) != 0) begin
    string      word;
    string      name;
    string      wanted;
    case_line_t line;
    int         fields;
    longint     at;
    int         sub;
    int         pos;
    int         rank;
    int         bg;
    int         ba;
    int         slot;
    line_no++;
    if ($sscanf(text, "%s", word) < 1 || word.substr(0, 0) == "#") continue;
    if (word == "reset") begin
      int len;
      if ($sscanf(text, "%s %d %d", word, at, len) != 3) case_fail(path, line_no, "bad reset line");
      reset_at.push_back(at);
      reset_len.push_back(len);
      if (at + longint'(len) > last_cycle) last_cycle = at + longint'(len);
      continue;
    end
    // Offers with overlapping scopes; this replay always runs with the bank obligation off
    if (word == "illegal") continue;
    if (word == "end") begin
      if ($sscanf(text, "%s %d", word, at) != 2) case_fail(path, line_no, "bad end line");
      if (at > last_cycle) last_cycle = at;
      continue;
    end
    // A trailing row number is not needed at the gate
    fields = $sscanf(text, "%d %d %d %s %d %d %d %d %s", at, sub, pos, name, rank, bg, ba, slot,
                     wanted);
    line.cycle = at;
    line.sub = sub;
    line.pos = pos;
    line.rank = rank;
    line.bg = bg;
    line.ba = ba;
    line.slot = slot;
    line.wanted = wanted;
    line.raw = 0;
    line.ca0 = '0;
    line.ca1 = '0;
    if (fields == 9 && name.len() > 4 && name.substr(0, 3) == "RAW:") begin
      string words;
      int    ca0;
      int    ca1;
      words = name.substr(4, name.len() - 1);
      for (int i = 0; i < words.len(); i++) if (words[i] == ":") words[i] = " ";
      if ($sscanf(words, "%h %h", ca0, ca1) == 2) begin
        line.raw       = 1;
        line.ca0       = CA_W'(ca0);
        line.ca1       = CA_W'(ca1);
        line.cls       = decode_class(line.ca0);
        line.two_cycle = !line.ca0[1];
        line.bg        = int'(line.ca0[CA_BG_LSB+:BG_W]);
        line.ba        = int'(line.ca0[CA_BA_LSB+:BA_W]);
      end
    end
    if (fields != 9 || (!line.raw && !class_of(name, line.cls, line.two_cycle))) begin
      case_fail(path, line_no, "cannot be replayed at the gate");
      continue;
    end
    line.line_no = line_no;
    lines.push_back(line);
    if (line.cycle > last_cycle) last_cycle = line.cycle;
  end
  $fclose(fd);

  foreach (lines[i]) begin
    if (lines[i].cycle < -2) begin
      case_checks++;
      if (lines[i].wanted != "LOST")
        case_fail(path, lines[i].line_no, $sformatf("offered in reset, expected %s", lines[i].wanted
                  ));
    end
  end

  // The case starts after a reset; gate cycle now decides the offer of cycle now-2
  begin
    stim_t stim;
    stim = empty_stim();
    stim.rst_n = 1'b0;
    run_cycle(stim);
  end
  for (longint now = 0; now <= last_cycle + 8; now++) begin
    stim_t stim;
    int    placed[$];
    stim = empty_stim();
    stim.rst_n = high_at(now, reset_at, reset_len);
    foreach (lines[i]) begin
      if (lines[i].cycle != now - 2) continue;
      // The tap drops offers made in reset or in its last cycle
      if (!high_at(now - 2, reset_at, reset_len) || !high_at(now - 1, reset_at, reset_len)) begin
        case_checks++;
        if (lines[i].wanted != "LOST")
          case_fail(path, lines[i].line_no, $sformatf(
                    "offered in reset, expected %s", lines[i].wanted));
        continue;
      end
      begin
        cand_t cand;
        cand = make_cand(lines[i].cls, lines[i].rank, lines[i].bg, lines[i].ba, lines[i].slot);
        cand.two_cycle = lines[i].two_cycle;
        cand.ca0[1] = !lines[i].two_cycle;
        if (lines[i].raw) begin
          cand.ca0 = lines[i].ca0;
          cand.ca1 = lines[i].ca1;
        end
        stim.cand[lines[i].sub][lines[i].pos] = cand;
        placed.push_back(i);
      end
    end

    // Close the permit that the expected leave-out names
    for (int s = 0; s < NUM_SUBCH; s++) begin
      int passes[NUM_KINDS];
      foreach (passes[k]) passes[k] = 0;
      for (int c = 0; c < NUM_CAND; c++) begin
        foreach (placed[p]) begin
          case_line_t line;
          int         kind;
          line = lines[placed[p]];
          if (line.sub != s || line.pos != c) continue;
          kind = kind_of(line.cls);
          case (line.wanted)
            "TIMING": stim.first_slot[s][line.rank][line.bg] = FIRST_SLOT_W'(NUM_SLOTS);
            "RAA": stim.act_block[s][line.rank][line.bg*BANKS_PER_BG+line.ba] = 1'b1;
            "THROTTLE": begin
              if (kind == 0) begin
                stim.rank_ok[s][line.rank] = 1'b0;
                stim.min_share_ok[s][line.rank] = 1'b0;
              end else if (kind == 1) begin
                stim.rd_allow[s] = ALLOW_W'(passes[kind]);
              end else if (kind == 2) begin
                stim.wr_allow[s] = ALLOW_W'(passes[kind]);
              end
            end
            "PASS": if (kind < 3) passes[kind]++;
            default: ;
          endcase
        end
      end
    end

    run_cycle(stim);

    foreach (placed[p]) begin
      case_line_t line;
      string      seen_name;
      bit         lost;
      line = lines[placed[p]];
      lost = !stim.rst_n || !high_at(now + 1, reset_at, reset_len);
      seen_name = lost ? "LOST" : outcome_name(seen.outcome[line.sub][line.pos]);
      case_checks++;
      if ({"OUT_", line.wanted} != seen_name && line.wanted != seen_name)
        case_fail(path, line.line_no, $sformatf("expected %s seen %s", line.wanted, seen_name));
    end
  end
  idle(HOLD_OFFERS);
endtask

task automatic replay_cases(string index);
  int    fd;
  string path;
  fd = $fopen(index, "r");
  if (fd == 0) begin
    case_fail(index, 0, "case index cannot be opened");
    return;
  end
  while ($fscanf(fd, "%s", path) == 1) replay_case(path);
  $fclose(fd);
  base.starve_bound = BOUND_QUIET;
  reset_block(1);
endtask
