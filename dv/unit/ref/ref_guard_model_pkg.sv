// Reference model of the refresh guard, kept as plain integers per rank and per bank.
package ref_guard_model_pkg;
  import tq_pkg::*;

  localparam int SUBCHANNELS = 2;
  localparam int RANKS = 4;
  localparam int BANKS = 32;
  localparam int LANES = 2;

  // Register reset values and the debt ceiling
  localparam int RESET_POSTPONE = 4;
  localparam int RESET_RAAIMT = 32;
  localparam int RESET_RAAMMT = 96;
  localparam int RESET_RH_HOT = 64;
  localparam int DEBT_CEILING = 15;
  localparam int COUNT_CEILING = 511;

  typedef enum int {
    UPDATE_NONE,
    UPDATE_REF,
    UPDATE_RFM,
    UPDATE_ACT
  } update_e;  // higher value wins

  // Expected ref_if values of one cycle
  typedef struct {
    bit urgent[SUBCHANNELS][RANKS];
    bit pullin[SUBCHANNELS][RANKS];
    bit col_exempt[SUBCHANNELS][RANKS];
    bit rfm_req[SUBCHANNELS][RANKS];
    bit act_block[SUBCHANNELS][RANKS][BANKS];
    bit hot[SUBCHANNELS][RANKS][BANKS];
    bit mmt_reach[SUBCHANNELS][RANKS];
    int mmt_bank[SUBCHANNELS][RANKS];
  } view_t;

  class ref_guard_model;
    int debt[SUBCHANNELS][RANKS];
    int timer[SUBCHANNELS][RANKS];
    bit self_refresh[SUBCHANNELS][RANKS];
    bit sb_done[SUBCHANNELS][RANKS][4];  // bank addresses refreshed since the last set
    bit request[SUBCHANNELS][RANKS];
    int request_age[SUBCHANNELS][RANKS];
    bit locked[SUBCHANNELS][RANKS];
    int raa[SUBCHANNELS][RANKS][BANKS];
    view_t view;  // outputs for the next cycle, before reset gating

    // Events of the last step, for scenario bookkeeping
    int paid[SUBCHANNELS][RANKS];
    bit ticked[SUBCHANNELS][RANKS];

    function new();
      reset();
    endfunction

    function void reset();
      for (int s = 0; s < SUBCHANNELS; s++) begin
        for (int r = 0; r < RANKS; r++) begin
          debt[s][r] = RESET_POSTPONE;
          timer[s][r] = 0;
          self_refresh[s][r] = 0;
          for (int a = 0; a < 4; a++) sb_done[s][r][a] = 0;
          request[s][r] = 0;
          request_age[s][r] = 0;
          locked[s][r] = 0;
          paid[s][r] = 0;
          ticked[s][r] = 0;
          for (int b = 0; b < BANKS; b++) raa[s][r][b] = RESET_RAAMMT;
        end
      end
      rank_view(RESET_POSTPONE);
      raa_view(RESET_RAAIMT, RESET_RAAMMT, RESET_RH_HOT);
      for (int s = 0; s < SUBCHANNELS; s++) begin
        for (int r = 0; r < RANKS; r++) begin
          view.mmt_reach[s][r] = 0;
          view.mmt_bank[s][r] = 0;
        end
      end
    endfunction

    function void rank_view(int postpone);
      for (int s = 0; s < SUBCHANNELS; s++) begin
        for (int r = 0; r < RANKS; r++) begin
          view.urgent[s][r] = debt[s][r] >= postpone;
          view.pullin[s][r] = request[s][r];
          view.col_exempt[s][r] = view.urgent[s][r];  // the pull-in request exempts nothing
        end
      end
    endfunction

    // Flags from the counts as they stand, before the passes of the cycle. A block that was 0 in
    // the view of this cycle and is 1 in the next one raises the reach pulse.
    function void raa_view(int raaimt, int raammt, int hot_level);
      for (int s = 0; s < SUBCHANNELS; s++) begin
        for (int r = 0; r < RANKS; r++) begin
          view.rfm_req[s][r] = 0;
          view.mmt_reach[s][r] = 0;
          view.mmt_bank[s][r] = 0;
          for (int b = 0; b < BANKS; b++) begin
            bit block = raa[s][r][b] >= raammt;
            if (block && !view.act_block[s][r][b] && !view.mmt_reach[s][r]) begin
              view.mmt_reach[s][r] = 1;
              view.mmt_bank[s][r] = b;
            end
            view.act_block[s][r][b] = block;
            view.hot[s][r][b] = raa[s][r][b] >= hot_level;
            if (raa[s][r][b] >= raaimt) view.rfm_req[s][r] = 1;
          end
        end
      end
    endfunction

    function bit is_hot(int dimm, bit [NUM_DIMMS-1:0] lost, logic [NUM_DIMMS-1:0][TEMP_W-1:0] raw,
                        logic [TEMP_W-1:0] high);
      shortint value, limit;
      value = shortint'(raw[dimm]);
      limit = shortint'(high);
      return lost[dimm] || value > limit;
    endfunction

    // One cycle: state and inputs of cycle t give state and outputs of cycle t+1
    function void step(cfg_t cfg, int hot_level, issue_t lane[SUBCHANNELS][LANES],
                       bit stalled[SUBCHANNELS][RANKS], bit [NUM_DIMMS-1:0] lost,
                       logic [NUM_DIMMS-1:0][TEMP_W-1:0] raw);
      int trefi = int'(cfg.trefi);
      int postpone = int'(cfg.postpone_limit);
      int floor_debt = -int'(cfg.pullin_limit);
      int timeout = int'(cfg.pullin_timeout);
      int imt = int'(cfg.raaimt);
      int mmt = int'(cfg.raammt);
      int dec = int'(cfg.raa_ref_dec);

      raa_view(imt, mmt, hot_level);
      for (int s = 0; s < SUBCHANNELS; s++) begin
        for (int r = 0; r < RANKS; r++) begin
          int interval;
          bit tick;
          int pay;
          bit entered;
          bit sr_after;
          int moved;
          update_e update[BANKS];

          interval = is_hot(r / 2, lost, raw, cfg.temp_high) ? trefi / 2 : trefi;
          tick = !self_refresh[s][r] && (timer[s][r] + 1 >= interval);

          // Lanes in offer order
          pay = 0;
          entered = 0;
          sr_after = self_refresh[s][r];
          foreach (update[b]) update[b] = UPDATE_NONE;
          for (int l = 0; l < LANES; l++) begin
            int bank;
            if (!lane[s][l].valid || int'(lane[s][l].rank) != r) continue;
            bank = 4 * int'(lane[s][l].bg) + int'(lane[s][l].ba);
            case (lane[s][l].cls)
              CLS_ACT: if (update[bank] < UPDATE_ACT) update[bank] = UPDATE_ACT;
              CLS_REF_AB, CLS_REF_SB, CLS_RFM_AB, CLS_RFM_SB: begin
                update_e kind;
                bit all_banks;
                kind = (lane[s][l].cls inside {CLS_REF_AB, CLS_REF_SB}) ? UPDATE_REF : UPDATE_RFM;
                all_banks = lane[s][l].cls inside {CLS_REF_AB, CLS_RFM_AB};
                for (int b = 0; b < BANKS; b++) begin
                  if ((all_banks || b % 4 == int'(lane[s][l].ba)) && update[b] < kind) update[b] = kind;
                end
              end
              default: ;
            endcase
            case (lane[s][l].cls)
              CLS_REF_AB: begin
                pay++;
                for (int a = 0; a < 4; a++) sb_done[s][r][a] = 0;
              end
              CLS_REF_SB: begin
                sb_done[s][r][lane[s][l].ba] = 1;
                if (sb_done[s][r][0] && sb_done[s][r][1] && sb_done[s][r][2] && sb_done[s][r][3]) begin
                  pay++;
                  for (int a = 0; a < 4; a++) sb_done[s][r][a] = 0;
                end
              end
              CLS_SRE: begin
                sr_after = 1;
                entered = 1;
              end
              CLS_EXIT: sr_after = 0;
              default: ;
            endcase
          end

          // Pull-in request, rows in the order of the table
          if (pay >= 1) begin
            request[s][r] = 0;
            request_age[s][r] = 0;
            locked[s][r] = 0;
          end else if (request[s][r] && request_age[s][r] >= timeout) begin
            request[s][r] = 0;
            request_age[s][r] = 0;
            locked[s][r] = 1;
          end else if (request[s][r]) begin
            request_age[s][r]++;
          end else if (stalled[s][r] && debt[s][r] >= 1 && !locked[s][r]) begin
            request[s][r] = 1;
            request_age[s][r] = 1;
          end else if (locked[s][r] && tick) begin
            locked[s][r] = 0;
          end

          // Debt
          moved = debt[s][r] + int'(tick) - pay;
          if (moved > DEBT_CEILING) moved = DEBT_CEILING;
          else if (moved < floor_debt && pay > int'(tick))
            moved = (debt[s][r] < floor_debt) ? debt[s][r] : floor_debt;
          debt[s][r] = moved;

          // Timer and self-refresh
          timer[s][r] = (tick || self_refresh[s][r] || entered) ? 0 : timer[s][r] + 1;
          self_refresh[s][r] = sr_after;

          // RAA counts
          for (int b = 0; b < BANKS; b++) begin
            case (update[b])
              UPDATE_ACT: if (raa[s][r][b] < COUNT_CEILING) raa[s][r][b]++;
              UPDATE_RFM: raa[s][r][b] = (raa[s][r][b] > imt) ? raa[s][r][b] - imt : 0;
              UPDATE_REF: raa[s][r][b] = (raa[s][r][b] > dec) ? raa[s][r][b] - dec : 0;
              default: ;
            endcase
          end

          paid[s][r] = pay;
          ticked[s][r] = tick;
        end
      end
      rank_view(postpone);
    endfunction
  endclass
endpackage
